// Stand-in for the stages, cores and slx_cpl: runs jobs and posts records in slot order.
module ring_sink
  import slx_pkg::*;
#(
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned NUM_CTX = 4,
    parameter int unsigned Seed = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic     [NUM_CORES-1:0] disp_valid_i,
    input  slx_job_t                 disp_job_i,
    output logic     [NUM_CORES-1:0] disp_ready_o,

    input  logic     err_valid_i,
    input  slx_job_t err_job_i,
    output logic     err_ready_o,

    input logic [NUM_CTX-1:0] abort_i,

    output logic     [NUM_CORES-1:0] cancel_valid_o,
    output slx_job_t [NUM_CORES-1:0] cancel_job_o,
    input  logic     [NUM_CORES-1:0] cancel_ready_i,

    output logic               notice_valid_o,
    output logic [CtxBits-1:0] notice_ctx_o,
    output logic               record_error_valid_o,
    output logic [CtxBits-1:0] record_error_ctx_o,

    output logic [NUM_CORES-1:0] core_busy_o,
    output logic [NUM_CORES-1:0] core_secret_o,
    output logic                 count_done_o,
    output logic                 count_error_o
);

  // KNOBS
  int unsigned ready_pct = 100;
  bit hold_cores = 0;
  int unsigned run_min = 1;
  int unsigned run_max = 4;
  longint unsigned long_tag = 64'hFFFF_FFFF_FFFF_FFFF;
  int unsigned long_cycles = 3000;
  int unsigned err_ready_pct = 100;
  int unsigned notice_pct = 100;
  logic [IndexBits-1:0] cq_mask[NUM_CTX];
  bit staging = 0;  // one staged job behind the running one, cancelled on abort

  // RECORD LOG
  ring_pkg::record_t records[$];
  int unsigned errors = 0;

  // STATE
  bit busy[NUM_CORES];
  slx_job_t running[NUM_CORES];
  int unsigned remaining[NUM_CORES];
  bit staged_valid[NUM_CORES];
  slx_job_t staged[NUM_CORES];
  int unsigned cancels = 0;
  slx_job_t finished[int unsigned];  // by ctx * 65536 + seq
  logic [IndexBits-1:0] next_seq[NUM_CTX];
  int unsigned notice_rotor;
  int unsigned rng;
  bit record_error_request = 0;
  int unsigned record_error_ctx = 0;

  function automatic int unsigned random_below(int unsigned bound);
    int unsigned value = tb_util_pkg::xorshift32(rng);
    return (bound == 0) ? 0 : value % bound;
  endfunction

  function automatic void finish(slx_job_t job);
    int unsigned key;
    key = int'(job.ctx) * 65536 + int'(job.seq);
    if (finished.exists(key)) begin
      $display("ring_sink: slot %0d of context %0d completed twice", job.seq, job.ctx);
      errors++;
    end
    finished[key] = job;
  endfunction

  // The testbench calls this when it enables a context, as slx_cpl restarts its count.
  function automatic void restart(int unsigned ctx);
    foreach (finished[key]) begin
      if (key / 65536 == ctx) begin
        $display("ring_sink: context %0d enabled with slot %0d unposted", ctx, key % 65536);
        errors++;
      end
    end
    next_seq[ctx] = '0;
  endfunction

  initial begin
    rng = 32'h1234_5678 ^ (Seed * 32'h0101_0101);
    for (int c = 0; c < NUM_CTX; c++) cq_mask[c] = '1;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < NUM_CORES; k++) begin
        busy[k] = 0;
        staged_valid[k] = 0;
      end
      cancel_valid_o <= '0;
      cancel_job_o <= '0;
      finished.delete();
      for (int c = 0; c < NUM_CTX; c++) next_seq[c] = '0;
      notice_rotor = 0;
      disp_ready_o <= '0;
      err_ready_o <= 1'b0;
      notice_valid_o <= 1'b0;
      notice_ctx_o <= '0;
      record_error_valid_o <= 1'b0;
      record_error_ctx_o <= '0;
      core_busy_o <= '0;
      core_secret_o <= '0;
      count_done_o <= 1'b0;
      count_error_o <= 1'b0;
    end else begin
      // cores
      for (int k = 0; k < NUM_CORES; k++) begin
        if (busy[k]) begin
          if (abort_i[running[k].ctx]) begin
            running[k].status = ST_ABORTED;
            finish(running[k]);
            busy[k] = 0;
          end else if (remaining[k] <= 1) begin
            finish(running[k]);
            busy[k] = 0;
          end else begin
            remaining[k]--;
          end
        end
        // staged jobs: cancelled on abort, otherwise started when the core is free
        if (cancel_valid_o[k] && cancel_ready_i[k]) begin
          staged_valid[k] = 0;
          cancel_valid_o[k] <= 1'b0;
          cancels++;
        end else if (staged_valid[k] && !cancel_valid_o[k] && abort_i[staged[k].ctx]) begin
          cancel_valid_o[k] <= 1'b1;
          cancel_job_o[k] <= staged[k];
          cancel_job_o[k].status <= ST_ABORTED;
        end else if (staged_valid[k] && !cancel_valid_o[k] && !busy[k]) begin
          busy[k] = 1;
          running[k] = staged[k];
          remaining[k] = (staged[k].tag == long_tag) ? long_cycles :
              run_min + random_below(run_max - run_min + 1);
          staged_valid[k] = 0;
        end
        if (disp_valid_i[k] && disp_ready_o[k]) begin
          if (busy[k] || staged_valid[k]) begin
            if (staged_valid[k]) begin
              $display("ring_sink: dispatch into the full stage of core %0d", k);
              errors++;
            end
            staged_valid[k] = 1;
            staged[k] = disp_job_i;
          end else begin
            busy[k] = 1;
            running[k] = disp_job_i;
            remaining[k] = (disp_job_i.tag == long_tag) ? long_cycles :
                run_min + random_below(run_max - run_min + 1);
          end
        end
      end

      // error path
      if (err_valid_i && err_ready_o) finish(err_job_i);

      // records in slot order, one per cycle
      notice_valid_o <= 1'b0;
      record_error_valid_o <= 1'b0;
      count_done_o   <= 1'b0;
      count_error_o  <= 1'b0;
      if (random_below(100) < notice_pct) begin
        for (int i = 0; i < NUM_CTX; i++) begin
          int unsigned c;
          int unsigned key;
          slx_status_e finished_status;
          c   = (notice_rotor + i) % NUM_CTX;
          key = c * 65536 + int'(next_seq[c]);
          if (finished.exists(key)) begin
            finished_status = finished[key].status;
            records.push_back('{ctx: 32'(c), seq: 32'(next_seq[c]),
                              sq_index: 32'(finished[key].sq_index), tag: finished[key].tag,
                              status: finished[key].status});
            finished.delete(key);
            next_seq[c] = (next_seq[c] + 1'b1) & cq_mask[c];
            // a requested record error fails the next record of its context
            if (record_error_request && c == record_error_ctx) begin
              record_error_valid_o <= 1'b1;
              record_error_ctx_o   <= CtxBits'(c);
              record_error_request = 0;
            end else begin
              count_done_o   <= 1'b1;
              count_error_o  <= finished_status != ST_DONE;
              notice_valid_o <= 1'b1;
              notice_ctx_o   <= CtxBits'(c);
            end
            notice_rotor = c + 1;
            break;
          end
        end
      end


      for (int k = 0; k < NUM_CORES; k++) begin
        disp_ready_o[k] <= (!busy[k] || (staging && !staged_valid[k])) && !hold_cores &&
            random_below(100) < ready_pct;
        core_busy_o[k]  <= busy[k];
        core_secret_o[k] <= busy[k] && running[k].secret;
      end
      err_ready_o <= random_below(100) < err_ready_pct;
    end
  end

endmodule
