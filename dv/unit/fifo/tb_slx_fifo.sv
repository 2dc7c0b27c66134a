// Random push and pop with backpressure on slx_fifo, checked against a queue.
module tb_slx_fifo;

  localparam int unsigned Width = 16;
  localparam int unsigned NumDepths = 3;  // depths 2, 4 and 8
  localparam int unsigned Cycles = 30000;
  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned ResetEvery = 9973;  // cycles between resets in traffic

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned cycle;
  int unsigned resets = 0;

  // CLOCK AND RESET
  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic apply_reset(input int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    resets++;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // DUTS AND CHECKERS
  for (genvar i = 0; i < NumDepths; i++) begin : gen_depth
    localparam int unsigned Depth = 2 << i;
    localparam int unsigned CountBits = $clog2(Depth + 1);

    logic push_valid;
    logic push_offer;  // as the FIFO sees it
    logic push_ready;
    logic [Width-1:0] push_data;
    logic pop_valid;
    logic pop_ready;
    logic [Width-1:0] pop_data;
    logic clear;
    logic [CountBits-1:0] count;
    logic full;
    logic empty;

    slx_fifo #(
        .Width(Width),
        .Depth(Depth)
    ) u_fifo (
        .clk_i(clk),
        .rst_ni(rst_n),
        .clear_i(clear),
        .push_valid_i(push_offer),
        .push_ready_o(push_ready),
        .push_data_i(push_data),
        .pop_valid_o(pop_valid),
        .pop_ready_i(pop_ready),
        .pop_data_o(pop_data),
        .count_o(count),
        .full_o(full),
        .empty_o(empty)
    );

    logic [Width-1:0] model[$];
    int unsigned state;
    int unsigned errors;
    int unsigned cycles_out_of_reset;
    int unsigned push_rate;  // percent
    int unsigned pop_rate;  // percent
    int unsigned pushes;
    int unsigned pops;
    int unsigned full_cycles;
    int unsigned blocked_pushes;
    int unsigned both_cycles;
    int unsigned clears;
    int unsigned reset_cycles;
    int unsigned release_pushes;
    logic release_push;

    // A push is offered from the reset release to the first edge, when the FIFO is
    // still inactive, and the producer then holds it like any other.
    assign release_push = rst_n && cycles_out_of_reset == 0;
    assign push_offer   = push_valid || release_push;

    initial begin
      if (!$value$plusargs("seed=%d", state)) state = 1;
      state = state * 7919 + i + 1;
      errors = 0;
      cycles_out_of_reset = 0;
      push_rate = 50;
      pop_rate = 50;
      pushes = 0;
      pops = 0;
      full_cycles = 0;
      blocked_pushes = 0;
      both_cycles = 0;
      clears = 0;
      reset_cycles = 0;
      release_pushes = 0;
    end

    // one random stream per FIFO
    function automatic int unsigned next_random();
      return tb_util_pkg::xorshift32(state);
    endfunction

    function automatic void fail(input string what);
      errors++;
      if (errors <= 10) $display("ERROR depth %0d cycle %0d: %s", Depth, cycle, what);
    endfunction

    // Outputs are sampled before the edge updates them, and inputs change with
    // nonblocking assignments.
    always @(posedge clk) begin
      if (!rst_n) begin
        reset_cycles++;
        if (push_ready) fail("push_ready high in reset");
        if (pop_valid) fail("pop_valid high in reset");
        if (count != 0) fail("count nonzero in reset");
      end
    end

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        model.delete();
        cycles_out_of_reset <= 0;
        push_valid <= 1'b0;
        push_data <= Width'(next_random());
        pop_ready <= 1'b0;
        clear <= 1'b0;
      end else begin
        automatic int unsigned size = model.size();
        automatic logic push_fire = push_offer && push_ready;
        automatic logic pop_fire = pop_valid && pop_ready;
        automatic logic expect_ready = (cycles_out_of_reset > 0) && (size < Depth);

        // STATUS
        if (32'(count) != size) fail($sformatf("count %0d, model %0d", count, size));
        if (empty != (size == 0)) fail($sformatf("empty %0b, model size %0d", empty, size));
        if (full != (size == Depth)) fail($sformatf("full %0b, model size %0d", full, size));
        if (pop_valid != (size != 0))
          fail($sformatf("pop_valid %0b, model size %0d", pop_valid, size));
        if (push_ready != expect_ready)
          fail($sformatf("push_ready %0b, expected %0b", push_ready, expect_ready));

        // PUSH FROM THE RESET RELEASE
        if (release_push) begin
          if (push_fire) fail("push taken at the first edge after reset");
          release_pushes++;
        end
        if (cycles_out_of_reset == 1 && !push_fire)
          fail("push offered at the reset release not taken at the second edge");

        // MODEL UPDATE
        if (clear) begin
          model.delete();
          clears++;
        end else begin
          if (pop_fire) begin
            automatic logic [Width-1:0] expected = model.pop_front();
            if (pop_data !== expected)
              fail($sformatf("popped %h, expected %h", pop_data, expected));
            pops++;
          end
          if (push_fire) begin
            model.push_back(push_data);
            pushes++;
          end
        end
        if (full) full_cycles++;
        if (full && push_valid) blocked_pushes++;
        if (push_fire && pop_fire) both_cycles++;
        cycles_out_of_reset <= cycles_out_of_reset + 1;

        // TRAFFIC PHASES
        if (cycle % PhaseCycles == 0) begin
          case (next_random() % 5)
            0: begin
              push_rate = 90;
              pop_rate  = 10;
            end
            1: begin
              push_rate = 10;
              pop_rate  = 90;
            end
            2: begin
              push_rate = 100;
              pop_rate  = 100;
            end
            3: begin
              push_rate = 70;
              pop_rate  = 40;
            end
            default: begin
              push_rate = 50;
              pop_rate  = 50;
            end
          endcase
        end

        // STIMULUS
        // The producer holds valid and data until the push is accepted.
        if (release_push) begin
          push_valid <= 1'b1;
        end else if (!push_valid || push_fire) begin
          push_valid <= (next_random() % 100) < push_rate;
          push_data  <= Width'(next_random());
        end
        pop_ready <= (next_random() % 100) < pop_rate;
        clear <= (next_random() % 400) == 0;
      end
    end
  end

  // SEQUENCE
  initial begin
    automatic int unsigned errors = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // Drop reset before the first edge, so that the checkers never see
    // the random power-up state.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    $display("tb_slx_fifo: seed %0d, %0d cycles", seed, Cycles);
    cycle = 0;
    apply_reset(3);
    while (cycle < Cycles) begin
      @(posedge clk);
      cycle++;
      if (cycle % ResetEvery == 0) apply_reset(1 + cycle % 4);
    end
    @(posedge clk);

    errors += gen_depth[0].errors;
    errors += gen_depth[1].errors;
    errors += gen_depth[2].errors;
    if (gen_depth[0].full_cycles == 0 || gen_depth[2].full_cycles == 0) begin
      $display("ERROR: a FIFO never filled");
      errors++;
    end
    if (gen_depth[0].both_cycles == 0 || gen_depth[2].both_cycles == 0) begin
      $display("ERROR: no cycle with push and pop together");
      errors++;
    end
    if (gen_depth[0].clears == 0 || gen_depth[0].reset_cycles < 4) begin
      $display("ERROR: no clear or no reset in traffic");
      errors++;
    end
    if (gen_depth[0].release_pushes != resets || gen_depth[1].release_pushes != resets ||
        gen_depth[2].release_pushes != resets) begin
      $display("ERROR: a reset release without a refused push");
      errors++;
    end
    $display("depth 2: %0d pushes, %0d pops, %0d full cycles, %0d blocked, %0d clears",
             gen_depth[0].pushes, gen_depth[0].pops, gen_depth[0].full_cycles,
             gen_depth[0].blocked_pushes, gen_depth[0].clears);
    $display("depth 4: %0d pushes, %0d pops, %0d full cycles, %0d blocked, %0d clears",
             gen_depth[1].pushes, gen_depth[1].pops, gen_depth[1].full_cycles,
             gen_depth[1].blocked_pushes, gen_depth[1].clears);
    $display("depth 8: %0d pushes, %0d pops, %0d full cycles, %0d blocked, %0d clears",
             gen_depth[2].pushes, gen_depth[2].pops, gen_depth[2].full_cycles,
             gen_depth[2].blocked_pushes, gen_depth[2].clears);
    if (errors != 0) begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "tb_slx_fifo failed");
    end
    $display("PASS");
    $finish;
  end

endmodule
