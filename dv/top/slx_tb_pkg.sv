// Classes of the top-level testbench.
package slx_tb_pkg;

  import slx_pkg::*;
  import slx_axi_pkg::*;

  typedef bit [4095:0] slx_tb_big_t;

  typedef enum byte {
    ACC_AR = "A",
    ACC_R  = "R",
    ACC_AW = "W",
    ACC_W  = "D",
    ACC_B  = "B"
  } slx_tb_access_e;

  typedef struct {
    longint unsigned cycle;
    slx_tb_access_e kind;
    bit [63:0] addr;
    int unsigned beats;
    bit [1:0] resp;
  } slx_tb_access_t;

  localparam int RESP_RESET = -1;  // access cut by reset

  // REGISTER OFFSETS
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_CONFIG = 12'h004;
  localparam bit [11:0] REG_CTRL = 12'h008;
  localparam bit [11:0] REG_STATUS = 12'h00C;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h010;
  localparam bit [11:0] REG_IRQ_MASK = 12'h014;
  localparam bit [11:0] REG_COAL_COUNT = 12'h018;
  localparam bit [11:0] REG_COAL_TIMEOUT = 12'h01C;
  localparam bit [11:0] REG_KEY_TIMEOUT = 12'h020;
  localparam bit [11:0] REG_KEY_DROPPED = 12'h024;
  localparam bit [11:0] REG_KEY_ABANDONED = 12'h028;
  localparam bit [11:0] REG_JOBS_DONE = 12'h030;
  localparam bit [11:0] REG_JOBS_ERROR = 12'h034;
  localparam bit [11:0] REG_FAULTS = 12'h038;
  localparam bit [11:0] REG_RERUNS = 12'h03C;
  localparam bit [11:0] REG_CYCLES = 12'h040;
  localparam bit [11:0] REG_BUSY0 = 12'h044;
  localparam bit [11:0] REG_DBG_CTRL = 12'h800;
  localparam bit [11:0] REG_DBG_STATUS = 12'h804;

  localparam bit [11:0] REG_SQ_BASE_LO = 12'h00;
  localparam bit [11:0] REG_SQ_BASE_HI = 12'h04;
  localparam bit [11:0] REG_CQ_BASE_LO = 12'h08;
  localparam bit [11:0] REG_CQ_BASE_HI = 12'h0C;
  localparam bit [11:0] REG_RING_SIZE = 12'h10;
  localparam bit [11:0] REG_SQ_TAIL = 12'h14;
  localparam bit [11:0] REG_SQ_HEAD = 12'h18;
  localparam bit [11:0] REG_CQ_HEAD = 12'h1C;
  localparam bit [11:0] REG_CQ_TAIL = 12'h20;
  localparam bit [11:0] REG_CTX_CTRL = 12'h24;
  localparam bit [11:0] REG_CTX_STATUS = 12'h28;

  // RESULT
  longint unsigned slx_tb_cycle = 0;  // rising edges since time zero
  int unsigned slx_tb_errors = 0;
  string slx_tb_first_error = "";

  function automatic void slx_tb_error(string message);
    slx_tb_errors++;
    if (slx_tb_errors == 1) slx_tb_first_error = message;
    if (slx_tb_errors <= 20) $display("[%0d] ERROR %s", slx_tb_cycle, message);
  endfunction

  function automatic void slx_tb_note(string message);
    $display("[%0d] %s", slx_tb_cycle, message);
  endfunction

  // LAST POST FIFO PLACE
  // Edges at which an in-order record reached the reorder storage with one
  // post FIFO place left while a stored record was ready to be read, and
  // those of them with the ready record of ctx 0, counted by the module.
  int unsigned slx_tb_last_place_meets;
  int unsigned slx_tb_last_place_ctx0;

  // ABORT BOUND
  // Terms of C + k*L in the interface specification, for one build. The
  // abort tests and the AbortEnds property of the ring both take them from here.
  function automatic int unsigned slx_tb_field_beats(int unsigned width);
    return (width + 2 + 127) / 128;
  endfunction

  function automatic int unsigned slx_tb_bound_k_writes(int unsigned width, int unsigned cores, int unsigned contexts,
                                                        int unsigned credit_jobs);
    int unsigned bursts = (3 * slx_tb_field_beats(width) + 15) / 16 + 1;
    return 16 * bursts + (2 * cores + 4 + credit_jobs * contexts) * (bursts + 1);
  endfunction

  function automatic int unsigned slx_tb_bound_k(int unsigned width, int unsigned cores, int unsigned contexts,
                                                 int unsigned credit_jobs);
    return 16 + 8 * cores + slx_tb_bound_k_writes(width, cores, contexts, credit_jobs);
  endfunction

  function automatic int unsigned slx_tb_bound_c(int unsigned width, int unsigned cores, int unsigned contexts,
                                                 int unsigned credit_jobs);
    int unsigned field_beats = slx_tb_field_beats(width);
    int unsigned z_core = (1 << $clog2(2 * field_beats + 4)) + 2;
    return 200 + z_core + 3 * cores * (cores + 1) * (9 * field_beats + 2) + 16 * slx_tb_bound_k(
        width, cores, contexts, credit_jobs
    );
  endfunction

  // ZEROIZATION WATCH
  // The testbench module samples the slot storage of every core from the arm
  // request to the first AW of a record in [low, high).
  localparam int unsigned ZeroStageBanks = 8;  // two slots, two operands, two halves
  localparam int unsigned ZeroResultBanks = 4;  // two slots, two banks

  bit slx_tb_zero_arm;
  bit slx_tb_zero_watching;
  bit slx_tb_zero_done;
  bit slx_tb_zero_sample;  // take the flags again at the next edge, against the same snapshot
  bit [63:0] slx_tb_zero_low;
  bit [63:0] slx_tb_zero_high;
  longint unsigned slx_tb_zero_cycle;  // edge of the record AW
  bit [CoresMax*ZeroStageBanks-1:0] slx_tb_zero_stage_clear;  // zero at the record
  bit [CoresMax*ZeroStageBanks-1:0] slx_tb_zero_stage_moved;  // differs from the arm snapshot at the record
  bit [CoresMax*ZeroStageBanks-1:0] slx_tb_zero_stage_touched;  // differed at some edge of the watch
  bit [CoresMax*ZeroResultBanks-1:0] slx_tb_zero_result_clear;
  bit [CoresMax*ZeroResultBanks-1:0] slx_tb_zero_result_moved;
  bit [CoresMax*ZeroResultBanks-1:0] slx_tb_zero_result_touched;

  // CORE CLEAR WATCH
  // While armed, the testbench module reads the registers of a core in the
  // first cycle of every secret result that the core offers.
  bit slx_tb_clear_watch;
  int unsigned slx_tb_clear_count[CoresMax];  // secret results read
  int unsigned slx_tb_clear_dirty[CoresMax];  // nonzero registers among them
  int unsigned slx_tb_clear_registers;  // registers of one read

  // STAGE SCAN WATCH
  // While armed, the testbench module follows each secret staging slot from
  // its key grant and reads the scan, slot and stream registers of its stage
  // in the first cycle after the slot's clearing, and again on request.
  bit slx_tb_scan_watch;
  bit slx_tb_scan_sample[CoresMax];  // read the core's last secret slot at the next edge
  string slx_tb_scan_where;  // names the requested read in its errors
  int unsigned slx_tb_scan_ends[CoresMax];  // secret slots read at the end of their clearing
  bit slx_tb_scan_aborted[CoresMax];  // the last of them died untaken, so its clearing followed the abort
  int unsigned slx_tb_scan_dirty[CoresMax];  // nonzero registers found
  int unsigned slx_tb_scan_registers;  // registers of the last read

  // RESULT HANDOVER WATCH
  // The testbench module logs every result that a core offers to the
  // completion unit, from the first cycle of the offer to its handshake.
  typedef struct {
    longint unsigned first;  // edge closing the first cycle of the offer
    longint unsigned taken;  // edge of the handshake, zero while it waits
    bit secret;
  } slx_tb_offer_t;

  slx_tb_offer_t slx_tb_offers[CoresMax][$];

  // COVERAGE EVENTS
  // The classes queue what they see, and the covergroups of the top module
  // sample the queue once a cycle.
  typedef enum int {
    COVER_RECORD,
    COVER_KEY_PACKET,
    COVER_KEY_DROP,
    COVER_KEY_WITHDRAW,
    COVER_CQ_FILL,
    COVER_IRQ
  } slx_tb_cover_e;

  typedef struct {
    slx_tb_cover_e kind;
    int unsigned   value[4];
  } slx_tb_cover_t;

  slx_tb_cover_t slx_tb_cover_queue[$];

  function automatic void slx_tb_cover_note(slx_tb_cover_e kind, int unsigned v0 = 0, int unsigned v1 = 0,
                                            int unsigned v2 = 0, int unsigned v3 = 0);
    slx_tb_cover_t entry;
    entry.kind = kind;
    entry.value[0] = v0;
    entry.value[1] = v1;
    entry.value[2] = v2;
    entry.value[3] = v3;
    slx_tb_cover_queue.push_back(entry);
  endfunction

  // Seeded generator of the testbench, independent of process scheduling.
  class slx_tb_rng;
    bit [63:0] state;

    function new(int unsigned seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ {32'h0, seed} * 64'hBF58_476D_1CE4_E5B9;
      if (state == 0) state = 1;
    endfunction

    function bit [31:0] next32();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit <= 1) return 0;
      return next32() % limit;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  `include "slx_tb_mem.svh"
  `include "slx_tb_lite.svh"
  `include "slx_tb_job.svh"
  `include "slx_tb_ctx.svh"
  `include "slx_tb_env.svh"
  `include "slx_tb_tests.svh"

endpackage
