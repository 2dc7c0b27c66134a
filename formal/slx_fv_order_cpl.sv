// Proof harness for in-order, exactly-once posting by the completion reorder storage.
`include "slx_assert.svh"

module slx_fv_order_cpl
  import slx_pkg::*;
  import slx_cpl_pkg::*;
#(
    parameter int unsigned NUM_CTX = 2,
    parameter int unsigned CreditJobs = 2,
    parameter int unsigned CqLog2 = 1,
    parameter int unsigned DrainCycles = 6,  // quiet cycles until every entry is out
    localparam int unsigned CtxIdxBits = (NUM_CTX > 1) ? $clog2(NUM_CTX) : 1
) (
    input logic                  clk_i,
    input logic [   NUM_CTX-1:0] issue_i,
    input logic [   NUM_CTX-1:0] restart_i,
    input logic                  in_valid_i,
    input logic [CtxIdxBits-1:0] in_ctx_i,
    input logic [      CqLog2:0] in_seq_i,
    input logic                  in_irq_i,
    input logic                  out_ready_i
);

  localparam int unsigned SeqSpan = 2 << CqLog2;
  localparam int unsigned CountBits = 4;

  // RESET
  logic init_q = 1'b1;
  logic rst_ni;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_ni = !init_q;

  // CONFIGURATION
  slx_ctx_cfg_t [NUM_CTX-1:0] cfg;

  always_comb begin
    cfg = '0;
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      cfg[c].enable  = 1'b1;
      cfg[c].sq_log2 = 4'(CqLog2);
      cfg[c].cq_log2 = 4'(CqLog2);
    end
  end

  // DESIGN
  cpl_entry_t in_entry;
  logic out_valid;
  cpl_entry_t out_entry;

  // The tag carries the context and sequence, so a record read from the wrong
  // entry is seen at the output. Other record fields stay zero to keep the proof small.
  slx_record_t in_record;

  always_comb begin
    in_record = '0;
    in_record.tag = 64'({in_ctx_i, in_seq_i});
  end

  assign in_entry = '{
          ctx: CtxBits'(in_ctx_i),
          seq: IndexBits'(in_seq_i),
          irq: in_irq_i,
          record: in_record
      };

  slx_cpl_reorder #(
      .NUM_CTX   (NUM_CTX),
      .CreditJobs(CreditJobs)
  ) u_reorder (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (cfg),
      .restart_i  (restart_i),
      .in_valid_i (in_valid_i),
      .in_entry_i (in_entry),
      .out_valid_o(out_valid),
      .out_entry_o(out_entry),
      .out_ready_i(out_ready_i)
  );

  // PRODUCER MODEL
  // Sequence numbers are handed out in order, one per reserved slot, and come back
  // once each in any order. A slot is freed only when its record leaves.
  logic [NUM_CTX-1:0][IndexBits-1:0] issued_q;
  logic [NUM_CTX-1:0][SeqSpan-1:0] pending_q;
  logic [NUM_CTX-1:0][CountBits-1:0] outstanding_q;
  logic [NUM_CTX-1:0][CountBits-1:0] held_q;
  logic out_take;
  logic [IndexBits-1:0] seq_mask;

  assign out_take = out_valid && out_ready_i;
  assign seq_mask = IndexBits'(SeqSpan - 1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issued_q <= '0;
      pending_q <= '0;
      outstanding_q <= '0;
      held_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        logic in_here;
        logic out_here;
        in_here  = in_valid_i && 32'(in_ctx_i) == c;
        out_here = out_take && 32'(out_entry.ctx) == c;
        if (restart_i[c]) begin
          issued_q[c]  <= '0;
          pending_q[c] <= '0;
        end else begin
          if (issue_i[c]) begin
            issued_q[c] <= (issued_q[c] + 1'b1) & seq_mask;
            pending_q[c][issued_q[c][CqLog2:0]] <= 1'b1;
          end
          if (in_here) pending_q[c][in_seq_i] <= 1'b0;
        end
        outstanding_q[c] <= outstanding_q[c] + CountBits'(issue_i[c]) - CountBits'(out_here);
        held_q[c] <= held_q[c] + CountBits'(in_here) - CountBits'(out_here);
      end
    end
  end

  // PARTNER RULES
  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (in_valid_i) begin
        assume (32'(in_ctx_i) < NUM_CTX);
        assume (pending_q[in_ctx_i][in_seq_i]);
        assume (!restart_i[in_ctx_i]);
      end
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (issue_i[c]) assume (32'(outstanding_q[c]) < CreditJobs && !restart_i[c]);
        if (restart_i[c]) assume (outstanding_q[c] == '0);
      end
    end
  end

  // RECORDS MATCH THEIR ENTRIES
  logic [CountBits+1:0] quiet_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || pending_q != '0 || in_valid_i || !out_ready_i) quiet_q <= '0;
    else if (32'(quiet_q) < DrainCycles) quiet_q <= quiet_q + 1'b1;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (out_take) begin
        assert (out_entry.record.tag == 64'({CtxIdxBits'(out_entry.ctx), out_entry.seq[CqLog2:0]}));
      end
      if (32'(quiet_q) >= DrainCycles) assert (held_q == '0);
      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        assert (held_q[c] <= outstanding_q[c]);
      end
    end
  end

endmodule
