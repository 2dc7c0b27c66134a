// Select codes, commands and sizes shared by the reduction core units.
package slx_core_pkg;

  // SELECT LINES OF THE BEZOUT VARIABLES
  // Lines 1 to 22 follow the iteration ops of one side, in the order
  // shift by 1 (k 0..1), shift by 2 (k -1..2), shift by 3 (k -3..4), sum and
  // difference (k -1..2).
  localparam int unsigned BzHold = 0;
  localparam int unsigned BzShift1 = 1;
  localparam int unsigned BzShift2 = 3;
  localparam int unsigned BzShift3 = 7;
  localparam int unsigned BzSum = 15;
  localparam int unsigned BzDiff = 19;
  localparam int unsigned BzClear = 23;
  localparam int unsigned BzInit = 24;
  localparam int unsigned BzRead = 25;
  localparam int unsigned BzLines = 26;

  // SELECT LINES OF A AND B
  localparam int unsigned AbHold = 0;
  localparam int unsigned AbShift1 = 1;  // 1..3 for shifts by 1..3
  localparam int unsigned AbSum = 4;
  localparam int unsigned AbDiff = 5;
  localparam int unsigned AbClear = 6;
  localparam int unsigned AbLoad = 7;
  localparam int unsigned AbRead = 8;
  localparam int unsigned AbLines = 9;

  // ITERATION OPS, one-hot in slx_ctl
  // An a-side op has index 1 + line, a b-side op 23 + line, with the line as
  // in the Bezout select above.
  localparam int unsigned OpHold = 0;
  localparam int unsigned OpSideA = 0;  // op = OpSideA + Bezout line
  localparam int unsigned OpSideB = 22;  // op = OpSideB + Bezout line
  localparam int unsigned OpInit = 45;
  localparam int unsigned OpCount = 46;

  // Bezout line of a shift by s (1..3) with k, and of a sum or difference with k
  function automatic int unsigned bz_shift_line(input int s, input int k);
    case (s)
      1: return BzShift1 + k;
      2: return BzShift2 + k + 1;
      default: return BzShift3 + k + 3;
    endcase
  endfunction

  // NEXT-CYCLE COMMANDS from slx_seq
  typedef enum logic [2:0] {
    CMD_HOLD    = 3'd0,
    CMD_ITER    = 3'd1,
    CMD_CLEAR   = 3'd2,
    CMD_INIT    = 3'd3,  // a and b from a0 and b0, u = n = 1, m = y = 0
    CMD_READ_AB = 3'd4,  // word readout of a and b
    CMD_READ_BZ = 3'd5   // word readout of u, y, m and n
  } slx_cmd_e;

  // SEQUENCER STATES AND RESULT PASSES
  typedef enum logic [3:0] {
    SQ_SWEEP,
    SQ_IDLE,
    SQ_DISPATCH,
    SQ_LOAD,
    SQ_INIT_PREP,
    SQ_INIT,
    SQ_ITER,
    SQ_POST_HOLD,
    SQ_POST_CHECK,
    SQ_SLOT,
    SQ_PASS,
    SQ_FINISH,
    SQ_FAIL,
    SQ_ABORT,
    SQ_RESULT,
    SQ_ZERO
  } slx_seq_state_e;

  typedef enum logic [2:0] {
    PS_SUM,
    PS_FIX,
    PS_COEF,
    PS_COPY,
    PS_REDUCE,
    PS_PICK
  } slx_seq_pass_e;

  // CONSTANT REGISTER COMMANDS (a0, b0 and their triples), current cycle
  typedef enum logic [1:0] {
    CONST_HOLD  = 2'd0,
    CONST_CLEAR = 2'd1,
    CONST_SHIFT = 2'd2   // shift right by a word, new word in at the top
  } slx_const_cmd_e;

  // CPA PASSES
  typedef enum logic [2:0] {
    PASS_PRE    = 3'd0,  // 3*a0 and 3*b0
    PASS_SUM    = 3'd1,  // a + b and -(a + b), shifted left by the power
    PASS_BUFFER = 3'd2,  // buffer or zero words to the result slot
    PASS_COEF   = 3'd3,  // +-(u + y) and +-(m + n)
    PASS_REDUCE = 3'd4   // INV candidates c + kA*M and c + kB*M
  } slx_pass_e;

  // CHECKER ACCUMULATORS
  typedef enum logic [2:0] {
    RES_A0  = 3'd0,
    RES_B0  = 3'd1,
    RES_SUM = 3'd2,  // a + b
    RES_CU  = 3'd3,
    RES_CM  = 3'd4
  } slx_residue_e;
  localparam int unsigned ResCount = 5;

  // EXPECTED VALUE OF A RESULT FIELD, as written at the core's result port
  typedef enum logic [2:0] {
    EXPECT_NONE = 3'd0,  // value checked elsewhere or field not written
    EXPECT_ZERO = 3'd1,
    EXPECT_G    = 3'd2,  // |a + b| shifted left by the common power
    EXPECT_CU   = 3'd3,
    EXPECT_CM   = 3'd4
  } slx_expect_e;

  localparam int unsigned ResBits = 61;  // residues mod 2^61 - 1

  // SIZES
  // words of the binary constant registers, which hold up to W + 2 bits
  function automatic int unsigned slx_const_words(input int unsigned width);
    return (width + 2 + 63) / 64;
  endfunction

  // words of one result field at the build width
  function automatic int unsigned slx_field_words(input int unsigned width);
    return 2 * ((width + 2 + 127) / 128);
  endfunction

  // entries of the CPA word buffer
  function automatic int unsigned slx_buffer_depth(input int unsigned width);
    return 1 << $clog2(slx_field_words(width) + 4);
  endfunction

  // cycles of the zeroization after a secret job, Z_core
  function automatic int unsigned slx_zeroize_cycles(input int unsigned width);
    return slx_buffer_depth(width) + 2;
  endfunction

  // 64-bit slices of a Bezout pair, one select copy each
  function automatic int unsigned slx_slices(input int unsigned width);
    return (width + 4 + 63) / 64;
  endfunction

  // DEBUG WINDOW
  localparam int unsigned DbgJobBits = 9;  // ct, opcode and context

  typedef struct packed {
    logic       halt;    // halt bit, already cleared when debug is not permitted
    logic       step;    // a step is waiting
    logic       select;  // DBG_SELECT written this cycle
    logic [3:0] code;    // register code of DBG_SELECT
    logic [7:0] word;
  } slx_dbg_req_t;

  typedef struct packed {
    logic        halted;      // held in ITER with no update in flight
    logic        step_taken;  // the waiting step is issued this cycle
    logic        ready;       // data holds the selected word
    logic [3:0]  state;
    logic [31:0] data;
  } slx_dbg_rsp_t;

endpackage
