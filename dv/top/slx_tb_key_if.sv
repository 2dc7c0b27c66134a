// Key port of the engine, with handshakes registered for the testbench.
interface slx_tb_key_if (
    input logic clk,
    input logic rst_n
);

  logic        req_valid;
  logic        req_ready;
  logic [ 3:0] req_id;
  logic [31:0] req_handle;
  logic [ 5:0] req_words;
  logic        in_valid;
  logic        in_ready;
  logic [ 3:0] in_id;
  logic [63:0] in_data;
  logic        in_last;
  logic        in_error;
  logic        out_valid;
  logic        out_ready;
  logic [ 3:0] out_id;
  logic [63:0] out_data;
  logic        out_last;
  logic [ 7:0] out_status;

  // SAMPLED AT THE RISING EDGE
  logic        rst_q;
  logic        req_valid_q;
  logic        req_fire_q;
  logic [41:0] req_q;  // {id, handle, words}
  logic        in_fire_q;
  logic        out_valid_q;
  logic        out_fire_q;
  logic [76:0] out_q;  // {id, data, last, status}

  always @(posedge clk) begin
    rst_q       <= rst_n;
    req_valid_q <= req_valid;
    req_fire_q  <= req_valid && req_ready;
    req_q       <= {req_id, req_handle, req_words};
    in_fire_q   <= in_valid && in_ready;
    out_valid_q <= out_valid;
    out_fire_q  <= out_valid && out_ready;
    out_q       <= {out_id, out_data, out_last, out_status};
  end

endinterface
