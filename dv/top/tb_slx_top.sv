// Top-level testbench of slx_top: AXI memory, register driver, rings and named tests.
module tb_slx_top #(
    parameter int unsigned W = 64,
    parameter int unsigned NUM_CORES = 1,
    parameter int unsigned NUM_CTX = 8,
    parameter int unsigned CreditJobs = 4 * NUM_CORES
);
  import slx_tb_pkg::*;

  logic clk = 1'b0;

  // The clock starts once the reset has fallen, so every asynchronously reset
  // flop sees a falling edge whatever its random initial value.
  initial begin
    #2;
    forever #1 clk = ~clk;
  end

  slx_tb_ctl_if ctl (.clk(clk));
  slx_tb_axi_if axi (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );
  slx_tb_axil_if axil (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );

  slx_tb_key_if key (
      .clk  (clk),
      .rst_n(ctl.rst_n)
  );

  // DESIGN
  slx_top #(
      .W         (W),
      .NUM_CORES (NUM_CORES),
      .NUM_CTX   (NUM_CTX),
      .CreditJobs(CreditJobs)
  ) u_top (
      .clk_i           (clk),
      .rst_ni          (ctl.rst_n),
      .debug_en_i      (ctl.debug_en),
      .irq_o           (ctl.irq),
      .s_axil_awvalid_i(axil.awvalid),
      .s_axil_awready_o(axil.awready),
      .s_axil_awaddr_i (axil.awaddr),
      .s_axil_wvalid_i (axil.wvalid),
      .s_axil_wready_o (axil.wready),
      .s_axil_wdata_i  (axil.wdata),
      .s_axil_wstrb_i  (axil.wstrb),
      .s_axil_bvalid_o (axil.bvalid),
      .s_axil_bready_i (axil.bready),
      .s_axil_bresp_o  (axil.bresp),
      .s_axil_arvalid_i(axil.arvalid),
      .s_axil_arready_o(axil.arready),
      .s_axil_araddr_i (axil.araddr),
      .s_axil_rvalid_o (axil.rvalid),
      .s_axil_rready_i (axil.rready),
      .s_axil_rdata_o  (axil.rdata),
      .s_axil_rresp_o  (axil.rresp),
      .m_axi_awvalid_o (axi.awvalid),
      .m_axi_awready_i (axi.awready),
      .m_axi_awid_o    (axi.awid),
      .m_axi_awaddr_o  (axi.awaddr),
      .m_axi_awlen_o   (axi.awlen),
      .m_axi_awsize_o  (axi.awsize),
      .m_axi_awburst_o (axi.awburst),
      .m_axi_awcache_o (axi.awcache),
      .m_axi_awprot_o  (axi.awprot),
      .m_axi_wvalid_o  (axi.wvalid),
      .m_axi_wready_i  (axi.wready),
      .m_axi_wdata_o   (axi.wdata),
      .m_axi_wstrb_o   (axi.wstrb),
      .m_axi_wlast_o   (axi.wlast),
      .m_axi_bvalid_i  (axi.bvalid),
      .m_axi_bready_o  (axi.bready),
      .m_axi_bid_i     (axi.bid),
      .m_axi_bresp_i   (axi.bresp),
      .m_axi_arvalid_o (axi.arvalid),
      .m_axi_arready_i (axi.arready),
      .m_axi_arid_o    (axi.arid),
      .m_axi_araddr_o  (axi.araddr),
      .m_axi_arlen_o   (axi.arlen),
      .m_axi_arsize_o  (axi.arsize),
      .m_axi_arburst_o (axi.arburst),
      .m_axi_arcache_o (axi.arcache),
      .m_axi_arprot_o  (axi.arprot),
      .m_axi_rvalid_i  (axi.rvalid),
      .m_axi_rready_o  (axi.rready),
      .m_axi_rid_i     (axi.rid),
      .m_axi_rdata_i   (axi.rdata),
      .m_axi_rresp_i   (axi.rresp),
      .m_axi_rlast_i   (axi.rlast),
      .key_req_valid_o (key.req_valid),
      .key_req_ready_i (key.req_ready),
      .key_req_id_o    (key.req_id),
      .key_req_handle_o(key.req_handle),
      .key_req_words_o (key.req_words),
      .key_in_valid_i  (key.in_valid),
      .key_in_ready_o  (key.in_ready),
      .key_in_id_i     (key.in_id),
      .key_in_data_i   (key.in_data),
      .key_in_last_i   (key.in_last),
      .key_in_error_i  (key.in_error),
      .key_out_valid_o (key.out_valid),
      .key_out_ready_i (key.out_ready),
      .key_out_id_o    (key.out_id),
      .key_out_data_o  (key.out_data),
      .key_out_last_o  (key.out_last),
      .key_out_status_o(key.out_status)
  );

  // CYCLES AND RESET RULES
  int unsigned since_release;  // rising edges with reset released, saturating
  int unsigned lite_writes;
  int unsigned lite_data;
  int unsigned lite_responses;
  int unsigned lite_reads;
  int unsigned lite_read_data;
  logic any_ready;
  logic any_valid;

  assign any_ready = axil.awready | axil.wready | axil.arready | axi.rready | axi.bready | key.in_ready;
  assign any_valid = axil.bvalid | axil.rvalid | axi.awvalid | axi.wvalid | axi.arvalid | key.req_valid | key.out_valid;

  always @(posedge clk) begin
    slx_tb_cycle = slx_tb_cycle + 1;
    if (!ctl.rst_n || since_release <= 1) begin
      if (any_ready) slx_tb_error($sformatf("a ready output is high %0d cycles after reset", since_release));
      if (any_valid) slx_tb_error($sformatf("a valid output is high %0d cycles after reset", since_release));
    end else if (since_release > 4 && !(axi.rready && axi.bready)) begin
      slx_tb_error("RREADY or BREADY low outside reset");
    end
    since_release <= !ctl.rst_n ? 0 : since_release == 32'hFFFF_FFFF ? since_release : since_release + 1;
  end

  // register port responses never outnumber requests
  always @(posedge clk) begin
    if (!ctl.rst_n) begin
      lite_writes <= 0;
      lite_data <= 0;
      lite_responses <= 0;
      lite_reads <= 0;
      lite_read_data <= 0;
    end else begin
      automatic int unsigned writes = lite_writes + (axil.awvalid && axil.awready);
      automatic int unsigned data = lite_data + (axil.wvalid && axil.wready);
      automatic int unsigned responses = lite_responses + (axil.bvalid && axil.bready);
      automatic int unsigned reads = lite_reads + (axil.arvalid && axil.arready);
      automatic int unsigned read_data = lite_read_data + (axil.rvalid && axil.rready);
      if (axil.bvalid && (responses > writes || responses > data)) slx_tb_error("register B without a write");
      if (axil.rvalid && read_data > reads) slx_tb_error("register R without a read");
      lite_writes <= writes;
      lite_data <= data;
      lite_responses <= responses;
      lite_reads <= reads;
      lite_read_data <= read_data;
    end
  end

  // LAST POST FIFO PLACE
  always @(posedge clk) begin
    if (ctl.rst_n && u_top.u_cpl.u_reorder.in_valid_i && u_top.u_cpl.u_reorder.in_next &&
        u_top.u_cpl.u_reorder.read_found && !u_top.u_cpl.u_reorder.rd_pending_q &&
        32'(u_top.u_cpl.u_reorder.post_count) == u_top.u_cpl.u_reorder.PostDepth - 1) begin
      slx_tb_last_place_meets++;
      if (u_top.u_cpl.u_reorder.ready_vec[0]) slx_tb_last_place_ctx0++;
    end
  end

  `include "slx_tb_cover.svh"
  `include "slx_tb_zero.svh"

  // RESULT HANDOVER WATCH
  for (genvar core = 0; core < NUM_CORES; core++) begin : g_offer
    logic valid_q;
    logic ready_q;
    logic secret_q;
    bit   offering;

    always @(posedge clk) begin
      valid_q  <= u_top.res_done_valid[core] === 1'b1;
      ready_q  <= u_top.res_done_ready[core] === 1'b1;
      secret_q <= u_top.res_done[core].job.secret === 1'b1;
    end

    always @(negedge clk) begin
      if (!ctl.rst_n) begin
        offering = 1'b0;
      end else if (valid_q) begin
        if (!offering) slx_tb_offers[core].push_back('{slx_tb_cycle, 0, secret_q});
        offering = !ready_q;
        if (ready_q) slx_tb_offers[core][$].taken = slx_tb_cycle;
      end
    end
  end

  // TEST
  longint unsigned watchdog;
  string test_name;

  always @(posedge clk) begin
    if (slx_tb_cycle > watchdog && watchdog != 0) begin
      $display("TEST %s FAIL: watchdog after %0d cycles", test_name, watchdog);
      $finish;
    end
  end

  initial begin
    slx_tb_env env;
    slx_tb_tests tests;
    string vectors;
    int unsigned seed;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("WATCHDOG=%d", watchdog)) watchdog = 5000000;
    // The synchronizer output is set high before the reset falls. An
    // asynchronously reset flop reacts to a falling edge only, and one that
    // starts low would otherwise keep its random state until the first clock.
    ctl.rst_n = 1'b1;
    ctl.debug_en = 1'b0;
    force u_top.u_rst_sync.sync_q = '1;
    #1 release u_top.u_rst_sync.sync_q;
    ctl.rst_n = 1'b0;

    env = new(axi, axil, seed, W, NUM_CTX, NUM_CORES, CreditJobs);
    env_cover = env;
    env.key = new(key, axi, axil, seed * 11 + 4);
    env.lite.drive_idle();
    env.mem.drive_idle();
    if ($value$plusargs("VECTORS=%s", vectors)) env.load_vectors(vectors);
    tests = new(env, ctl, seed);
    $display("[0] test %s seed %0d W %0d cores %0d contexts %0d", test_name, seed, W, NUM_CORES, NUM_CTX);

    fork
      env.mem.run();
      env.key.run();
      env.consumer();
    join_none
    repeat (8) @(negedge clk);
    ctl.rst_n = 1'b1;

    tests.run(test_name);
    repeat (20) @(negedge clk);
    if (slx_tb_errors == 0) $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL: %s (%0d errors)", test_name, slx_tb_first_error, slx_tb_errors);
    $finish;
  end

endmodule
