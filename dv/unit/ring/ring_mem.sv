// Host memory model answering descriptor reads of DMA client 0.
module ring_mem
  import slx_axi_pkg::*;
#(
    parameter int unsigned Seed = 1
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic         rd_req_valid_i,
    input  dma_rd_req_t  rd_req_i,
    output logic         rd_req_ready_o,
    output logic         rd_beat_valid_o,
    output dma_rd_beat_t rd_beat_o
);

  localparam int unsigned BeatBits = 128;

  // KNOBS
  int unsigned latency_min = 2;
  int unsigned latency_max = 20;
  int unsigned ready_pct = 80;
  int unsigned gap_pct = 10;
  int unsigned foreign_pct = 10;  // beats of other clients, which the ring must ignore

  // CONTENTS AND LOG
  logic [BeatBits-1:0] mem[longint unsigned];  // by beat address
  bit bad[longint unsigned];  // beat addresses answered with an error
  longint unsigned read_log[$];  // request addresses in issue order
  int unsigned protocol_errors = 0;

  typedef struct {
    dma_rd_req_t req;
    longint      due;
  } pending_t;

  pending_t pending[$];
  int unsigned beat_index;
  longint now;
  int unsigned rng;

  function automatic int unsigned random_below(int unsigned bound);
    int unsigned value = tb_util_pkg::xorshift32(rng);
    return (bound == 0) ? 0 : value % bound;
  endfunction

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    return low + random_below(high - low + 1);
  endfunction

  initial rng = 32'h9E37_79B9 ^ Seed;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending.delete();
      beat_index = 0;
      rd_req_ready_o <= 1'b0;
      rd_beat_valid_o <= 1'b0;
      rd_beat_o <= '0;
    end else begin
      now++;
      if (rd_req_valid_i && rd_req_ready_o) begin
        if (rd_req_i.client != '0 || rd_req_i.beats != 12'd4 || rd_req_i.addr[5:0] != '0) begin
          $display("ring_mem: bad request client %0d beats %0d addr %h", rd_req_i.client,
                   rd_req_i.beats, rd_req_i.addr);
          protocol_errors++;
        end
        pending.push_back('{req: rd_req_i,
                          due: now + longint'(random_range(latency_min, latency_max))});
        read_log.push_back(rd_req_i.addr);
      end

      rd_beat_valid_o <= 1'b0;
      if (pending.size() != 0 && pending[0].due <= now && random_below(100) >= gap_pct) begin
        longint unsigned address;
        address = (pending[0].req.addr >> 4) + beat_index;
        rd_beat_valid_o <= 1'b1;
        rd_beat_o.client <= '0;
        rd_beat_o.tag <= pending[0].req.tag;
        rd_beat_o.beat <= 12'(beat_index);
        rd_beat_o.data <= mem.exists(
            address
        ) ? mem[address] : {4{32'(random_below(
            32'hFFFF_FFFF
        ))}};
        rd_beat_o.error <= bad.exists(address);
        rd_beat_o.last <= (beat_index + 1 == pending[0].req.beats);
        beat_index++;
        if (beat_index == pending[0].req.beats) begin
          beat_index = 0;
          void'(pending.pop_front());
        end
      end else if (random_below(100) < foreign_pct) begin
        rd_beat_valid_o <= 1'b1;
        rd_beat_o.client <= 3'(1 + random_below(3));
        rd_beat_o.tag <= 8'(random_below(256));
        rd_beat_o.beat <= 12'(random_below(16));
        rd_beat_o.data <= {4{32'(random_below(32'hFFFF_FFFF))}};
        rd_beat_o.error <= random_below(2) == 1;
        rd_beat_o.last <= random_below(2) == 1;
      end
      rd_req_ready_o <= random_below(100) < ready_pct;
    end
  end

endmodule
