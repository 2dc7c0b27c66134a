// Debug window driver, readouts and the model's per-update trace

localparam bit [11:0] REG_DBG_SELECT = 12'h808;
localparam bit [11:0] REG_DBG_DATA = 12'h80C;

// READOUT REGISTER CODES
localparam int unsigned DBG_A = 0;
localparam int unsigned DBG_B = 1;
localparam int unsigned DBG_U = 2;
localparam int unsigned DBG_Y = 3;
localparam int unsigned DBG_M = 4;
localparam int unsigned DBG_N = 5;
localparam int unsigned DBG_DELTA = 6;
localparam int unsigned DBG_COUNT = 7;
localparam int unsigned DBG_JOB = 8;
localparam int unsigned DBG_VALUES = 7;  // a, b, u, y, m, n and delta, all signed

// One readout of a core, or one row of the trace. Values are sign-extended to the full width.
class slx_tb_dbg_state;
  slx_tb_big_t value[DBG_VALUES];
  int unsigned count;
  bit [31:0] job;
  bit refused;  // some access of the readout answered SLVERR

  function string describe();
    return $sformatf(
        "count %0d a %0h b %0h u %0h y %0h m %0h n %0h delta %0d",
        count,
        value[DBG_A],
        value[DBG_B],
        value[DBG_U],
        value[DBG_Y],
        value[DBG_M],
        value[DBG_N],
        $signed(
            value[DBG_DELTA][31:0]
        )
    );
  endfunction
endclass

// A traced job: its vector line and the state before and after each update
class slx_tb_dbg_trace;
  slx_tb_job job;
  slx_tb_dbg_state rows[$];
  string line;  // the job line, to place a fresh copy of the job

  // Updates after which the core still holds. The update that ends the run releases it.
  function int unsigned last_held();
    return job.ct ? rows.size() - 2 : job.iterations - 1;
  endfunction

  function slx_tb_job copy(string name);
    slx_tb_job fresh = new();
    void'(fresh.parse(line));
    fresh.name = name;
    return fresh;
  endfunction
endclass

function automatic slx_tb_big_t slx_tb_dbg_signed(bit negative, slx_tb_big_t magnitude);
  return negative ? -magnitude : magnitude;
endfunction

// Traces from the model's file, one job line followed by its rows.
function automatic void slx_tb_dbg_load(string path, ref slx_tb_dbg_trace traces[$]);
  int fd = $fopen(path, "r");
  string line;
  slx_tb_dbg_trace trace;
  if (fd == 0) begin
    slx_tb_error($sformatf("cannot open trace file %s", path));
    return;
  end
  while ($fgets(
      line, fd
  )) begin
    string body;
    if (line.len() < 4 || line[0] == "#") continue;
    body = line.substr(4, line.len() - 1);
    if (line.substr(0, 3) == "job ") begin
      trace = new();
      trace.job = new();
      trace.line = body;
      if (!trace.job.parse(body)) slx_tb_error($sformatf("bad trace job line: %s", line));
      traces.push_back(trace);
    end else if (line.substr(0, 3) == "row " && trace != null) begin
      slx_tb_dbg_state row = new();
      int unsigned sign[DBG_VALUES];
      slx_tb_big_t magnitude[DBG_VALUES];
      int count = $sscanf(
          body,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          row.count,
          sign[0],
          magnitude[0],
          sign[1],
          magnitude[1],
          sign[2],
          magnitude[2],
          sign[3],
          magnitude[3],
          sign[4],
          magnitude[4],
          sign[5],
          magnitude[5],
          sign[6],
          magnitude[6]
      );
      if (count != 15) slx_tb_error($sformatf("bad trace row: %s", line));
      for (int unsigned i = 0; i < DBG_VALUES; i++) row.value[i] = slx_tb_dbg_signed(sign[i][0], magnitude[i]);
      trace.rows.push_back(row);
    end else begin
      slx_tb_error($sformatf("unparsed trace line: %s", line));
    end
  end
  $fclose(fd);
  slx_tb_note($sformatf("%0d traced jobs from %s", traces.size(), path));
endfunction

class slx_tb_dbg;

  slx_tb_lite lite;
  int unsigned num_cores;
  int unsigned build_width;
  int unsigned value_words;  // words read of each signed value, the widest register plus sign
  bit halt_set[CoresMax];  // halt bits as last written

  function new(slx_tb_lite lite, int unsigned cores, int unsigned width);
    this.lite   = lite;
    num_cores   = cores;
    build_width = width;
    value_words = (width + 4 + 31) / 32;
  endfunction

  // Halt and step are cleared by reset and by a drop of the permission.
  function void forget();
    foreach (halt_set[c]) halt_set[c] = 0;
  endfunction

  // CONTROL
  task control(int unsigned core, bit halt, bit step, output int resp);
    lite.write(REG_DBG_CTRL, {26'h0, core[1:0], 2'b00, step, halt}, resp);
    if (resp == RESP_OKAY) halt_set[core] = halt;
  endtask

  task halt(int unsigned core, bit value = 1);
    int resp;
    control(core, value, 0, resp);
    if (resp != RESP_OKAY) slx_tb_error($sformatf("debug: halt %0d of core %0d answered %0d", value, core, resp));
  endtask

  task halt_all(bit value = 1);
    for (int unsigned core = 0; core < num_cores; core++) halt(core, value);
  endtask

  // Selects a core for the status and readout, keeping its halt bit.
  task select(int unsigned core);
    halt(core, halt_set[core]);
  endtask

  task status(int unsigned core, output bit [31:0] value, output int resp);
    int write_resp;
    control(core, halt_set[core], 0, write_resp);
    lite.read(REG_DBG_STATUS, value, resp);
    if (write_resp != RESP_OKAY) resp = write_resp;
  endtask

  // Waits until the selected core reads halted. Returns 0 on a timeout or a refused access.
  task wait_halted(int unsigned core, int unsigned timeout, output bit halted);
    bit [31:0] value;
    int resp;
    longint unsigned start = slx_tb_cycle;
    halted = 0;
    forever begin
      status(core, value, resp);
      if (resp != RESP_OKAY) return;
      if (value[0]) break;
      if (slx_tb_cycle - start > timeout) return;
      repeat (4) @(negedge lite.vif.clk);
    end
    halted = 1;
  endtask

  // One update of a halted core. The step that ends the run is not waited
  // for, because the core then goes on.
  task step(int unsigned core, bit wait_halted = 1);
    int resp;
    control(core, 1, 1, resp);
    if (resp != RESP_OKAY) slx_tb_error($sformatf("debug: step of core %0d answered %0d", core, resp));
    else if (wait_halted) wait_step(core, 2000);
  endtask

  // Waits until the selected core reads halted with no step waiting.
  task wait_step(int unsigned core, int unsigned timeout);
    bit [31:0] value;
    bit [31:0] control_value;
    int resp;
    longint unsigned start = slx_tb_cycle;
    forever begin
      lite.read(REG_DBG_CTRL, control_value, resp);
      lite.read(REG_DBG_STATUS, value, resp);
      if (resp != RESP_OKAY) begin
        slx_tb_error($sformatf("debug: status read after a step answered %0d", resp));
        return;
      end
      if (value[0] && !control_value[1]) return;
      if (slx_tb_cycle - start > timeout) begin
        slx_tb_error($sformatf("debug: core %0d not halted again %0d cycles after a step", core, timeout));
        return;
      end
    end
  endtask

  // READOUT
  task read_word(int unsigned code, int unsigned word, output bit [31:0] data, output int resp);
    int select_resp;
    lite.write(REG_DBG_SELECT, {16'h0, word[7:0], 4'h0, code[3:0]}, select_resp);
    lite.read(REG_DBG_DATA, data, resp);
    if (select_resp != RESP_OKAY) resp = select_resp;
  endtask

  task read_value(int unsigned code, int unsigned words, output slx_tb_big_t value, output int resp);
    bit [31:0] data;
    int word_resp;
    value = '0;
    resp  = RESP_OKAY;
    for (int unsigned k = 0; k < words; k++) begin
      read_word(code, k, data, word_resp);
      if (word_resp != RESP_OKAY) resp = word_resp;
      value[32*k+:32] = data;
    end
    if (value[32*words-1]) for (int unsigned k = words; k < $bits(slx_tb_big_t) / 32; k++) value[32*k+:32] = '1;
  endtask

  // Everything of the selected core, in register order.
  task readout(int unsigned core, output slx_tb_dbg_state state);
    int resp;
    bit [31:0] data;
    state = new();
    select(core);
    for (int unsigned code = 0; code < DBG_VALUES; code++) begin
      read_value(code, code == DBG_DELTA ? 1 : value_words, state.value[code], resp);
      if (resp != RESP_OKAY) state.refused = 1;
    end
    read_word(DBG_COUNT, 0, data, resp);
    state.count = data;
    if (resp != RESP_OKAY) state.refused = 1;
    read_word(DBG_JOB, 0, state.job, resp);
    if (resp != RESP_OKAY) state.refused = 1;
  endtask

  // CHECKS
  function bit same(slx_tb_dbg_state seen, slx_tb_dbg_state expected, string where);
    string names[DBG_VALUES] = '{"a", "b", "u", "y", "m", "n", "delta"};
    bit match = seen.count == expected.count;
    for (int unsigned code = 0; code < DBG_VALUES; code++) begin
      int unsigned words = code == DBG_DELTA ? 1 : value_words;
      for (int unsigned k = 0; k < words; k++)
      if (seen.value[code][32*k+:32] != expected.value[code][32*k+:32]) begin
        slx_tb_error($sformatf(
                     "%s: %s word %0d reads %h, model %h",
                     where,
                     names[code],
                     k,
                     seen.value[code][32*k+:32],
                     expected.value[code][32*k+:32]
                     ));
        match = 0;
      end
    end
    if (seen.count != expected.count)
      slx_tb_error($sformatf("%s: iteration count %0d, model %0d", where, seen.count, expected.count));
    return match;
  endfunction

  // Words above each register and the reserved codes, on a halted core already selected.
  task check_extension(slx_tb_dbg_state expected, string where);
    bit [31:0] data;
    int resp;
    for (int unsigned code = 0; code < DBG_VALUES; code++) begin
      bit [31:0] sign = expected.value[code][$bits(slx_tb_big_t)-1] ? '1 : '0;
      int unsigned word = code == DBG_DELTA ? 1 : 255;
      read_word(code, word, data, resp);
      if (resp != RESP_OKAY || data != sign)
        slx_tb_error($sformatf("%s: register %0d word %0d reads %h (%0d), not its sign", where, code, word, data, resp
                     ));
    end
    for (int unsigned code = DBG_COUNT; code < 16; code++) begin
      int unsigned word = code <= DBG_JOB ? 1 : 0;
      read_word(code, word, data, resp);
      if (resp != RESP_OKAY || data != 0)
        slx_tb_error($sformatf("%s: register %0d word %0d reads %h (%0d), not 0", where, code, word, data, resp));
    end
  endtask

  // The job register expected for a job of a context.
  function bit [31:0] job_word(slx_tb_job job);
    return {23'h0, job.ct, job.opcode[3:0], job.ctx[3:0]};
  endfunction

  // The core's own operands after strip and swap.
  function void operands(slx_tb_job job, output slx_tb_big_t a0, output slx_tb_big_t b0);
    a0 = job.a >> job.power;
    b0 = job.b >> job.power;
    if (job.swap) begin
      slx_tb_big_t swapped = a0;
      a0 = b0;
      b0 = swapped;
    end
  endfunction

  // Both Bezout identities in exact integers, on any readout of a valid job.
  function bit identities(slx_tb_dbg_state seen, slx_tb_job job, string where);
    slx_tb_big_t a0;
    slx_tb_big_t b0;
    bit match = 1;
    operands(job, a0, b0);
    if (seen.value[DBG_U] * a0 + seen.value[DBG_M] * b0 != seen.value[DBG_A]) begin
      slx_tb_error($sformatf("%s: u*a0 + m*b0 != a in %s", where, seen.describe()));
      match = 0;
    end
    if (seen.value[DBG_Y] * a0 + seen.value[DBG_N] * b0 != seen.value[DBG_B]) begin
      slx_tb_error($sformatf("%s: y*a0 + n*b0 != b in %s", where, seen.describe()));
      match = 0;
    end
    return match;
  endfunction

endclass

`include "slx_tb_dbg_tests.svh"
