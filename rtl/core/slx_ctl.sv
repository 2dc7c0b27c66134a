// Next-cycle control of the reduction from exact low bits of every candidate.
`include "slx_assert.svh"

module slx_ctl
  import slx_pkg::*;
  import slx_core_pkg::*;
#(
    parameter  int unsigned W  = 64,
    localparam int unsigned NS = slx_slices(W),
    localparam int unsigned D  = slx_delta_bits(W)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic zeroize_end_i, // last cycle of a zeroization, assertions only

    input slx_cmd_e                 cmd_i,       // what the state does next cycle
    input logic     [WidthBits-1:0] bitlen_a_i,
    input logic     [WidthBits-1:0] bitlen_b_i,

    input logic [5:0] a_sum_low_i,
    input logic [5:0] a_carry_low_i,
    input logic [5:0] b_sum_low_i,
    input logic [5:0] b_carry_low_i,
    input logic [5:0] u_sum_low_i,
    input logic [5:0] u_carry_low_i,
    input logic [5:0] y_sum_low_i,
    input logic [5:0] y_carry_low_i,
    input logic [2:0] a0_low_i,
    input logic [5:0] b0_low_i,
    input logic       zero_a_i,
    input logic       zero_b_i,

    output logic [NS-1:0][AbLines-1:0] sel_a_o,
    output logic [NS-1:0][AbLines-1:0] sel_b_o,
    output logic [NS-1:0][BzLines-1:0] sel_u_o,
    output logic [NS-1:0][BzLines-1:0] sel_y_o,
    output logic signed [D-1:0] delta_o,
    output logic zero_run_o,  // the zero flag that ends a fast run
    output logic upset_o  // op or delta failed its check since the last load
);

  // KIND, SHIFT AND K OF AN ITERATION LINE
  // kind 0 is a shift, 1 a sum, 2 a difference
  function automatic int line_kind(input int line);
    return (line >= BzDiff) ? 2 : (line >= BzSum) ? 1 : 0;
  endfunction

  function automatic int line_shift(input int line);
    return (line >= BzSum) ? 2 : (line >= BzShift3) ? 3 : (line >= BzShift2) ? 2 : 1;
  endfunction

  function automatic int line_k(input int line);
    if (line >= BzDiff) return line - BzDiff - 1;
    if (line >= BzSum) return line - BzSum - 1;
    if (line >= BzShift3) return line - BzShift3 - 3;
    if (line >= BzShift2) return line - BzShift2 - 1;
    return line - BzShift1;
  endfunction

  // k in K(s) from the residue (-v*b0) mod 2^s
  function automatic int k_of(input logic [2:0] residue, input int s);
    int modulus, low;
    modulus = 1 << s;
    low = int'(residue) & (modulus - 1);
    return (low > (modulus >> 1)) ? low - modulus : low;
  endfunction

  // CONSTANTS OF THE JOB
  // k*b0 mod 64 for k = -3..4, and (-v*b0) mod 8 for v = 0..7. b0 is stable
  // long before the first iteration, so both tables are simply registered.
  logic [7:0][5:0] kb0_q;
  logic [7:0][2:0] neg_vb0_q;

  always_ff @(posedge clk_i) begin
    for (int ki = 0; ki < 8; ki++) begin
      kb0_q[ki] <= 6'(b0_low_i * 6'(ki - 3));
      neg_vb0_q[ki] <= 3'(-(b0_low_i[2:0] * 3'(ki)));
    end
  end

  // EXACT LOW BITS
  logic [5:0] a6, b6, u6, y6, upy, umy, ymu;
  logic [2:0] apb, amb, bma;  // bits 4:2 of a + b, a - b and b - a
  logic [7:0][5:0] uk, yk;
  logic [3:0][5:0] su, du, dy;

  assign a6  = a_sum_low_i + a_carry_low_i;
  assign b6  = b_sum_low_i + b_carry_low_i;
  assign u6  = u_sum_low_i + u_carry_low_i;
  assign y6  = y_sum_low_i + y_carry_low_i;
  assign apb = 3'((a6[4:0] + b6[4:0]) >> 2);
  assign amb = 3'((a6[4:0] - b6[4:0]) >> 2);
  assign bma = 3'((b6[4:0] - a6[4:0]) >> 2);
  assign upy = u6 + y6;
  assign umy = u6 - y6;
  assign ymu = y6 - u6;

  for (genvar ki = 0; ki < 8; ki++) begin : gen_shift_low
    assign uk[ki] = u6 + kb0_q[ki];
    assign yk[ki] = y6 + kb0_q[ki];
  end

  for (genvar ki = 0; ki < 4; ki++) begin : gen_pair_low
    assign su[ki] = upy + kb0_q[ki+2];
    assign du[ki] = umy + kb0_q[ki+2];
    assign dy[ki] = ymu - kb0_q[ki+2];
  end

  // CANDIDATE LOW BITS PER OP
  logic [OpCount-1:0][2:0] a_cand, b_cand, u_cand, y_cand;
  logic [OpCount-1:0][2:0] step_index;  // 0..6 for steps -3..3, 7 for the start value

  assign a_cand[OpHold] = a6[2:0];
  assign b_cand[OpHold] = b6[2:0];
  assign u_cand[OpHold] = u6[2:0];
  assign y_cand[OpHold] = y6[2:0];
  assign step_index[OpHold] = 3'd3;

  assign a_cand[OpInit] = a0_low_i;
  assign b_cand[OpInit] = b0_low_i[2:0];
  assign u_cand[OpInit] = 3'd1;
  assign y_cand[OpInit] = 3'd0;
  assign step_index[OpInit] = 3'd7;

  for (genvar line = 1; line <= 22; line++) begin : gen_op
    localparam int Kind = line_kind(line);
    localparam int S = line_shift(line);
    localparam int K = line_k(line);
    localparam int unsigned OpA = OpSideA + line;
    localparam int unsigned OpB = OpSideB + line;

    assign b_cand[OpA] = b6[2:0];
    assign y_cand[OpA] = y6[2:0];
    assign a_cand[OpB] = a6[2:0];
    assign u_cand[OpB] = u6[2:0];
    assign step_index[OpA] = (Kind == 0) ? 3'(3 - S) : 3'd2;
    assign step_index[OpB] = (Kind == 0) ? 3'(3 + S) : 3'd4;

    if (Kind == 0) begin : gen_shift
      assign a_cand[OpA] = a6[S+2:S];
      assign u_cand[OpA] = uk[K+3][S+2:S];
      assign b_cand[OpB] = b6[S+2:S];
      assign y_cand[OpB] = yk[K+3][S+2:S];
    end else if (Kind == 1) begin : gen_sum
      assign a_cand[OpA] = apb;
      assign u_cand[OpA] = su[K+1][4:2];
      assign b_cand[OpB] = apb;
      assign y_cand[OpB] = su[K+1][4:2];
    end else begin : gen_diff
      assign a_cand[OpA] = amb;
      assign u_cand[OpA] = du[K+1][4:2];
      assign b_cand[OpB] = bma;
      assign y_cand[OpB] = dy[K+1][4:2];
    end
  end

  // DELTA
  // Every step is precomputed with saturation, and the op in flight picks one.
  localparam logic signed [D:0] DeltaMax = (D + 1)'((1 << (D - 1)) - 1);
  localparam logic signed [D:0] DeltaMin = -(D + 1)'(1 << (D - 1));
  localparam logic signed [WidthBits:0] StartMax = (WidthBits + 1)'((1 << (D - 1)) - 1);
  localparam logic signed [WidthBits:0] StartMin = -(WidthBits + 1)'(1 << (D - 1));

  logic [OpCount-1:0] op_q;
  logic signed [D-1:0] delta_q, delta_d;
  logic [7:0][D-1:0] delta_step;
  logic signed [WidthBits:0] start_diff;

  assign start_diff = $signed({1'b0, bitlen_a_i}) - $signed({1'b0, bitlen_b_i});

  always_comb begin
    for (int st = 0; st < 7; st++) begin
      logic signed [D:0] sum;
      sum = (D + 1)'(delta_q) + (D + 1)'(st - 3);
      delta_step[st] = (sum > DeltaMax) ? D'(DeltaMax) : (sum < DeltaMin) ? D'(DeltaMin) : D'(sum);
    end
    delta_step[7] = (start_diff > StartMax) ? D'(StartMax) :
                    (start_diff < StartMin) ? D'(StartMin) : D'(start_diff);
  end

  // LATE SELECT BY THE OP IN FLIGHT
  logic [2:0] a_next, b_next, u_next, y_next;

  always_comb begin
    a_next  = '0;
    b_next  = '0;
    u_next  = '0;
    y_next  = '0;
    delta_d = '0;
    for (int op = 0; op < OpCount; op++) begin
      a_next |= {3{op_q[op]}} & a_cand[op];
      b_next |= {3{op_q[op]}} & b_cand[op];
      u_next |= {3{op_q[op]}} & u_cand[op];
      y_next |= {3{op_q[op]}} & y_cand[op];
      delta_d |= {D{op_q[op]}} & delta_step[step_index[op]];
    end
  end

  // DECODE OF THE NEXT OP
  logic [OpCount-1:0] iter_op;

  logic use_sum;
  logic [2:0] residue;
  logic [2:1] even_low;
  int shift_amount, k_value, line_index;

  always_comb begin
    iter_op = '0;
    use_sum = 1'b0;
    residue = '0;
    even_low = !a_next[0] ? a_next[2:1] : b_next[2:1];
    shift_amount = even_low[1] ? 1 : even_low[2] ? 2 : 3;
    k_value = 0;
    line_index = 0;
    if (!a_next[0] || !b_next[0]) begin
      residue = !a_next[0] ? neg_vb0_q[u_next] : neg_vb0_q[y_next];
      k_value = k_of(residue, shift_amount);
      line_index = bz_shift_line(shift_amount, k_value);
      iter_op[(!a_next[0]?OpSideA : OpSideB)+line_index] = 1'b1;
    end else begin
      use_sum = (a_next[1:0] + b_next[1:0]) == 2'b00;
      residue = neg_vb0_q[use_sum?u_next+y_next : u_next-y_next];
      k_value = k_of(residue, 2);
      line_index = (use_sum ? BzSum : BzDiff) + k_value + 1;
      iter_op[(delta_d[D-1]?OpSideB : OpSideA)+line_index] = 1'b1;
    end
  end

  // NEXT SELECTS
  logic zero_seen_q, zero_force;
  logic [OpCount-1:0] op_d;
  logic [AbLines-1:0] sel_a_d, sel_b_d;
  logic [BzLines-1:0] sel_u_d, sel_y_d;

  // UPDATE-ALIGNED ZERO FLAG
  // A debug halt puts holds between updates, while the zero flag lags the
  // state by cycles. The flag is therefore taken from the state before the
  // second-latest update that changed it, so exactly ZeroLag updates follow
  // the zero state however the holds fall. Without holds this is the flag
  // itself. The flags seen during the load still describe the state before it.
  logic applied_q, zero_before_q, zero_lagged_q;
  logic zero_before, zero_lagged, zero_flag;

  assign zero_before = applied_q ? (zero_a_i || zero_b_i) : zero_before_q;
  assign zero_lagged = op_q[OpHold] ? zero_lagged_q : zero_before;
  assign zero_flag   = zero_lagged && !op_q[OpInit];
  assign zero_run_o  = zero_flag;
  assign zero_force  = zero_flag || zero_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      applied_q <= 1'b0;
      zero_before_q <= 1'b0;
      zero_lagged_q <= 1'b0;
    end else begin
      applied_q <= !op_q[OpHold];
      zero_before_q <= zero_before && cmd_i != CMD_INIT && cmd_i != CMD_CLEAR;
      zero_lagged_q <= zero_lagged && cmd_i != CMD_INIT && cmd_i != CMD_CLEAR;
    end
  end

  always_comb begin
    op_d = '0;
    sel_a_d = '0;
    sel_b_d = '0;
    sel_u_d = '0;
    sel_y_d = '0;
    unique case (cmd_i)
      CMD_CLEAR: begin
        op_d[OpHold] = 1'b1;
        sel_a_d[AbClear] = 1'b1;
        sel_b_d[AbClear] = 1'b1;
        sel_u_d[BzClear] = 1'b1;
        sel_y_d[BzClear] = 1'b1;
      end
      CMD_INIT: begin
        op_d[OpInit] = 1'b1;
        sel_a_d[AbLoad] = 1'b1;
        sel_b_d[AbLoad] = 1'b1;
        sel_u_d[BzInit] = 1'b1;
        sel_y_d[BzInit] = 1'b1;
      end
      CMD_READ_AB: begin
        op_d[OpHold] = 1'b1;
        sel_a_d[AbRead] = 1'b1;
        sel_b_d[AbRead] = 1'b1;
        sel_u_d[BzHold] = 1'b1;
        sel_y_d[BzHold] = 1'b1;
      end
      CMD_READ_BZ: begin
        op_d[OpHold] = 1'b1;
        sel_a_d[AbHold] = 1'b1;
        sel_b_d[AbHold] = 1'b1;
        sel_u_d[BzRead] = 1'b1;
        sel_y_d[BzRead] = 1'b1;
      end
      CMD_ITER: begin
        op_d = zero_force ? OpCount'(1) : iter_op;
        sel_a_d[AbHold] = op_d[OpHold];
        sel_b_d[AbHold] = op_d[OpHold];
        sel_u_d[BzHold] = op_d[OpHold];
        sel_y_d[BzHold] = op_d[OpHold];
        for (int line = 1; line <= 22; line++) begin
          sel_u_d[line] = op_d[OpSideA+line];
          sel_y_d[line] = op_d[OpSideB+line];
          sel_u_d[BzHold] |= op_d[OpSideB+line];
          sel_y_d[BzHold] |= op_d[OpSideA+line];
          sel_a_d[AbHold] |= op_d[OpSideB+line];
          sel_b_d[AbHold] |= op_d[OpSideA+line];
          if (line >= BzDiff) begin
            sel_a_d[AbDiff] |= op_d[OpSideA+line];
            sel_b_d[AbDiff] |= op_d[OpSideB+line];
          end else if (line >= BzSum) begin
            sel_a_d[AbSum] |= op_d[OpSideA+line];
            sel_b_d[AbSum] |= op_d[OpSideB+line];
          end else begin
            sel_a_d[AbShift1+line_shift(line)-1] |= op_d[OpSideA+line];
            sel_b_d[AbShift1+line_shift(line)-1] |= op_d[OpSideB+line];
          end
        end
      end
      default: begin
        op_d[OpHold] = 1'b1;
        sel_a_d[AbHold] = 1'b1;
        sel_b_d[AbHold] = 1'b1;
        sel_u_d[BzHold] = 1'b1;
        sel_y_d[BzHold] = 1'b1;
      end
    endcase
  end

  // UPSET CHECKS
  // The op register must stay one-hot, and delta must keep the parity
  // predicted beside it from the same op. Both checks end in a sticky flag
  // that the sequencer reads at the post check, so nothing here reaches the
  // selects. Delta is stale in the cycle of the INIT op, which reloads it, so
  // its parity is not compared there.
  localparam int unsigned HotGroups = (OpCount + 7) / 8;

  logic [7:0] step_parity;
  logic delta_parity_d, delta_parity_q;
  logic [HotGroups-1:0] group_any, group_many;
  logic op_any, op_many, op_error, delta_error, upset_q;

  always_comb begin
    delta_parity_d = 1'b0;
    for (int st = 0; st < 8; st++) step_parity[st] = ^delta_step[st];
    for (int op = 0; op < OpCount; op++) begin
      delta_parity_d |= op_q[op] & step_parity[step_index[op]];
    end
  end

  always_comb begin
    group_any  = '0;
    group_many = '0;
    for (int i = 0; i < OpCount; i++) begin
      group_any[i/8] |= op_q[i];
      for (int j = i + 1; j < OpCount; j++) begin
        if (i / 8 == j / 8) group_many[i/8] |= op_q[i] & op_q[j];
      end
    end
    op_any  = |group_any;
    op_many = |group_many;
    for (int i = 0; i < HotGroups; i++) begin
      for (int j = i + 1; j < HotGroups; j++) op_many |= group_any[i] & group_any[j];
    end
  end

  assign op_error = !op_any || op_many;
  assign delta_error = (^delta_q != delta_parity_q) && !op_q[OpInit];
  assign upset_o = upset_q;

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q <= OpCount'(1);
      delta_q <= '0;
      delta_parity_q <= 1'b0;
      zero_seen_q <= 1'b0;
      upset_q <= 1'b0;
    end else begin
      op_q <= op_d;
      delta_q <= (cmd_i == CMD_CLEAR) ? '0 : delta_d;
      delta_parity_q <= (cmd_i == CMD_CLEAR) ? 1'b0 : delta_parity_d;
      if (cmd_i == CMD_INIT || cmd_i == CMD_CLEAR) begin
        upset_q <= 1'b0;
      end else if (op_error || delta_error) begin
        upset_q <= 1'b1;
      end
      if (cmd_i == CMD_INIT || cmd_i == CMD_CLEAR) begin
        zero_seen_q <= 1'b0;
      end else if (cmd_i == CMD_ITER && zero_flag) begin
        zero_seen_q <= 1'b1;
      end
    end
  end

  // SELECT COPIES
  // One copy of the selects per 64-bit slice bounds the load of each flop. The
  // keep attribute sits on the process, because Yosys merges equal flops
  // despite a keep on the declaration.
  logic [NS-1:0][AbLines-1:0] sel_a_q, sel_b_q;
  logic [NS-1:0][BzLines-1:0] sel_u_q, sel_y_q;

  (* keep = "true" *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int sl = 0; sl < NS; sl++) begin
        sel_a_q[sl] <= AbLines'(1) << AbClear;
        sel_b_q[sl] <= AbLines'(1) << AbClear;
        sel_u_q[sl] <= BzLines'(1) << BzClear;
        sel_y_q[sl] <= BzLines'(1) << BzClear;
      end
    end else begin
      for (int sl = 0; sl < NS; sl++) begin
        sel_a_q[sl] <= sel_a_d;
        sel_b_q[sl] <= sel_b_d;
        sel_u_q[sl] <= sel_u_d;
        sel_y_q[sl] <= sel_y_d;
      end
    end
  end

  assign sel_a_o = sel_a_q;
  assign sel_b_o = sel_b_q;
  assign sel_u_o = sel_u_q;
  assign sel_y_o = sel_y_q;
  assign delta_o = delta_q;

  // ASSERTIONS
  logic state_cleared;

  assign state_cleared = delta_q == '0 && !delta_parity_q && !zero_seen_q && kb0_q == '0 &&
      neg_vb0_q == '0 && !zero_before_q && !zero_lagged_q;

  `SLX_ASSERT(Zeroized, zeroize_end_i |=> state_cleared, clk_i, rst_ni)
  `SLX_ASSERT(OpOneHot, $onehot(op_q), clk_i, rst_ni)
  `SLX_ASSERT(NextOpOneHot, $onehot(op_d), clk_i, rst_ni)
  `SLX_ASSERT(NoUpset, !upset_q, clk_i, rst_ni)
  `SLX_ASSERT(NoUpdateAfterZero, !(cmd_i == CMD_ITER && zero_seen_q) || op_d[OpHold], clk_i, rst_ni)

endmodule
