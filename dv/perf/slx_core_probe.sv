// Per-job timing of slx_core taken from its ports, for the performance runs.
module slx_core_probe
  import slx_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        job_take_i,
    input slx_staged_t job_i,
    input logic        word_valid_i,
    input logic        word_last_i,
    input logic        res_wr_valid_i,
    input logic        res_done_valid_i,
    input logic        res_done_ready_i,
    // only the status, rerun flag and iteration count of the result are reported
    /* verilator lint_off UNUSEDSIGNAL */
    input slx_result_t res_done_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  typedef struct {
    slx_staged_t staged;
    longint unsigned take;
    longint unsigned last_word;  // first stream only, a rerun streams again
    longint unsigned first_write;
    bit word_seen;
    bit write_seen;
  } job_record_t;

  longint unsigned cycle;
  job_record_t in_flight[$];

  // Cycles are counted on the same edges as the core testbench, so take_to_done
  // matches its take-to-res_done count. The probe drives nothing, so its own
  // state is kept in blocking assignments.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle = 0;
      in_flight.delete();
    end else begin
      automatic longint unsigned now = cycle + 1;
      cycle = now;

      // TAKE
      if (job_take_i) begin
        automatic job_record_t entry;
        entry.staged = job_i;
        entry.take = now;
        entry.last_word = 0;
        entry.first_write = 0;
        entry.word_seen = 1'b0;
        entry.write_seen = 1'b0;
        in_flight.push_back(entry);
      end

      // OPERAND STREAM AND RESULT WORDS
      if (word_valid_i && word_last_i && in_flight.size() != 0 && !in_flight[$].word_seen) begin
        in_flight[$].last_word = now;
        in_flight[$].word_seen = 1'b1;
      end
      if (res_wr_valid_i && in_flight.size() != 0 && !in_flight[0].write_seen) begin
        in_flight[0].first_write = now;
        in_flight[0].write_seen  = 1'b1;
      end

      // RESULT
      if (res_done_valid_i && res_done_ready_i && in_flight.size() != 0) begin
        automatic job_record_t entry = in_flight.pop_front();
        automatic longint window = -1;  // no result word or no operand stream
        if (entry.word_seen && entry.write_seen)
          window = longint'(entry.first_write - entry.last_word);
        $display(
            "SLX_PERF op %0d ct %0d w %0d op_status %0h status %0h rerun %0d iterations %0d take_to_done %0d last_word_to_write %0d",
            int'(entry.staged.job.opcode), entry.staged.job.ct, entry.staged.job.width,
            entry.staged.op_status, res_done_i.status, res_done_i.rerun, res_done_i.iterations,
            now - entry.take, window);
      end
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule

bind slx_core slx_core_probe u_perf_probe (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .job_take_i      (job_take_o),
    .job_i           (job_i),
    .word_valid_i    (word_valid_i),
    .word_last_i     (word_last_i),
    .res_wr_valid_i  (res_wr_valid_o),
    .res_done_valid_i(res_done_valid_o),
    .res_done_ready_i(res_done_ready_i),
    .res_done_i      (res_done_o)
);
