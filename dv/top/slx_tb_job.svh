// One job: its vector from the reference model, its descriptor and what its record must show

class slx_tb_job;

  // VECTOR
  int unsigned opcode;
  bit ct;
  int unsigned width;
  slx_tb_big_t a;
  slx_tb_big_t b;
  int unsigned status;
  slx_tb_big_t g;
  bit sign_a;
  slx_tb_big_t mag_a;
  bit sign_b;
  slx_tb_big_t mag_b;
  slx_tb_big_t inv;
  int unsigned iterations;
  int unsigned power;
  bit swap;

  // DESCRIPTOR
  bit [31:0] control;
  bit [31:0] key_handle;
  bit [63:0] tag;
  bit [63:0] a_addr;
  bit [31:0] a_len;
  bit [31:0] b_len;
  bit [63:0] b_addr;
  bit [63:0] res_addr;
  bit [31:0] res_len;
  bit [95:0] reserved;

  // EXPECTATION
  int unsigned exp_status;
  bit [63:0] exp_tag;
  int unsigned exp_iterations;
  bit check_result;  // result area must hold the model's bytes
  bit untouched;  // result area must keep its fill
  bit no_access;  // no operand or result access at all
  bit may_abort;  // ABORTED is accepted in place of the real status
  bit may_key_error;  // KEY_ERROR is accepted in place of the real status
  bit may_skip;  // the job may end without a record (abort, ERROR)
  bit any_status;  // status not predicted, the record is still checked for order

  // BOOKKEEPING
  int unsigned ctx;
  int unsigned index;
  bit [63:0] fill_addr;  // result area and guard, filled before the job
  int unsigned fill_bytes;
  int unsigned log_start;  // first log entry of the job's life
  longint unsigned doorbell_cycle;
  longint unsigned record_cycle;  // record write address seen on the bus
  int unsigned seen_status;
  string name;

  function bit parse(string line);
    int count;
    int unsigned sa;
    int unsigned sb;
    int unsigned sw;
    int unsigned mode;
    count = $sscanf(
        line,
        "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
        opcode,
        mode,
        width,
        a,
        b,
        status,
        g,
        sa,
        mag_a,
        sb,
        mag_b,
        inv,
        iterations,
        power,
        sw
    );
    if (count != 15) return 0;
    ct = mode[0];
    sign_a = sa[0];
    sign_b = sb[0];
    swap = sw[0];
    return 1;
  endfunction

  // SIZES
  function int unsigned operand_bytes();
    return 16 * ((width + 127) / 128);
  endfunction

  function int unsigned field_bytes();
    return 16 * ((width + 2 + 127) / 128);
  endfunction

  function int unsigned result_bytes();
    return opcode == OP_INV ? field_bytes() : 3 * field_bytes();
  endfunction

  // DESCRIPTOR DEFAULTS
  function void make_descriptor(bit [63:0] tag_value);
    control = '0;
    control[3:0] = opcode[3:0];
    control[4] = ct;
    control[27:16] = width[11:0];
    key_handle = '0;
    tag = tag_value;
    reserved = '0;
    a_len = operand_bytes();
    b_len = operand_bytes();
    res_len = result_bytes();
    exp_tag = tag_value;
    expect_model();
  endfunction

  // Expectation of a job that runs, from the model's status.
  function void expect_model();
    exp_status = status;
    exp_iterations = iterations;
    no_access = 0;
    check_result = status inside {ST_DONE, ST_NOT_INVERTIBLE} ||
        (ct && status inside {ST_ZERO_OPERAND, ST_RANGE_ERROR});
    untouched = !check_result;
  endfunction

  // Expectation of a descriptor that fails its checks.
  function void expect_rejected(int unsigned code);
    exp_status = code;
    exp_iterations = 0;
    check_result = 0;
    untouched = 1;
    no_access = 1;
  endfunction

  function slx_tb_big_t field(bit negative, slx_tb_big_t magnitude);
    return negative ? -magnitude : magnitude;
  endfunction

  function bit [7:0] result_byte(int unsigned offset);
    int unsigned size = field_bytes();
    int unsigned lane = offset / size;
    int unsigned position = offset % size;
    slx_tb_big_t value;
    if (exp_status inside {ST_ZERO_OPERAND, ST_RANGE_ERROR}) return 8'h00;
    if (opcode == OP_INV) value = inv;
    else if (lane == 0) value = g;
    else if (lane == 1) value = field(sign_a, mag_a);
    else value = field(sign_b, mag_b);
    return value[8*position+:8];
  endfunction

  function string describe();
    return
        $sformatf("ctx %0d index %0d (%s op %0d ct %0d w %0d A %0h B %0h)", ctx, index, name, opcode, ct, width, a, b);
  endfunction

endclass
