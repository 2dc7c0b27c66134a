// Gate-level testbench of slx_top at W = 128: reset from X and one XGCD job.
`timescale 1ns / 1ps

module tb_slx_gate;

  localparam int unsigned FieldBits = 256;
  localparam int unsigned MemoryBeats = 2048;
  localparam logic [63:0] SqBase = 64'h1000;
  localparam logic [63:0] CqBase = 64'h2000;
  localparam logic [63:0] AAddr = 64'h3000;
  localparam logic [63:0] BAddr = 64'h3100;
  localparam logic [63:0] ResAddr = 64'h4000;
  localparam logic [63:0] Tag = 64'h5a5a_0123_4567_89ab;
  localparam int unsigned TimeoutCycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT OUTPUTS
  // Every output reaches the testbench 1 ns late, so a process at the clock
  // edge sees the value from before the edge in the zero-delay netlist.
  wire irq;
  wire axil_awready;
  wire axil_wready;
  wire axil_bvalid;
  wire [1:0] axil_bresp;
  wire axil_arready;
  wire axil_rvalid;
  wire [31:0] axil_rdata;
  wire [1:0] axil_rresp;
  wire awvalid;
  wire [3:0] awid;
  wire [63:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire [3:0] awcache;
  wire [2:0] awprot;
  wire wvalid;
  wire [127:0] wdata;
  wire [15:0] wstrb;
  wire wlast;
  wire bready;
  wire arvalid;
  wire [3:0] arid;
  wire [63:0] araddr;
  wire [7:0] arlen;
  wire [2:0] arsize;
  wire [1:0] arburst;
  wire [3:0] arcache;
  wire [2:0] arprot;
  wire rready;
  wire key_req_valid;
  wire [3:0] key_req_id;
  wire [31:0] key_req_handle;
  wire [5:0] key_req_words;
  wire key_in_ready;
  wire key_out_valid;
  wire [3:0] key_out_id;
  wire [63:0] key_out_data;
  wire key_out_last;
  wire [7:0] key_out_status;
  wire dut_irq;
  wire dut_axil_awready;
  wire dut_axil_wready;
  wire dut_axil_bvalid;
  wire [1:0] dut_axil_bresp;
  wire dut_axil_arready;
  wire dut_axil_rvalid;
  wire [31:0] dut_axil_rdata;
  wire [1:0] dut_axil_rresp;
  wire dut_awvalid;
  wire [3:0] dut_awid;
  wire [63:0] dut_awaddr;
  wire [7:0] dut_awlen;
  wire [2:0] dut_awsize;
  wire [1:0] dut_awburst;
  wire [3:0] dut_awcache;
  wire [2:0] dut_awprot;
  wire dut_wvalid;
  wire [127:0] dut_wdata;
  wire [15:0] dut_wstrb;
  wire dut_wlast;
  wire dut_bready;
  wire dut_arvalid;
  wire [3:0] dut_arid;
  wire [63:0] dut_araddr;
  wire [7:0] dut_arlen;
  wire [2:0] dut_arsize;
  wire [1:0] dut_arburst;
  wire [3:0] dut_arcache;
  wire [2:0] dut_arprot;
  wire dut_rready;
  wire dut_key_req_valid;
  wire [3:0] dut_key_req_id;
  wire [31:0] dut_key_req_handle;
  wire [5:0] dut_key_req_words;
  wire dut_key_in_ready;
  wire dut_key_out_valid;
  wire [3:0] dut_key_out_id;
  wire [63:0] dut_key_out_data;
  wire dut_key_out_last;
  wire [7:0] dut_key_out_status;

  assign #1 {
    irq,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_bresp,
    axil_arready,
    axil_rvalid,
    axil_rdata,
    axil_rresp,
    awvalid,
    awid,
    awaddr,
    awlen,
    awsize,
    awburst,
    awcache,
    awprot,
    wvalid,
    wdata,
    wstrb,
    wlast,
    bready,
    arvalid,
    arid,
    araddr,
    arlen,
    arsize,
    arburst,
    arcache,
    arprot,
    rready,
    key_req_valid,
    key_req_id,
    key_req_handle,
    key_req_words,
    key_in_ready,
    key_out_valid,
    key_out_id,
    key_out_data,
    key_out_last,
    key_out_status
  } = {
    dut_irq,
    dut_axil_awready,
    dut_axil_wready,
    dut_axil_bvalid,
    dut_axil_bresp,
    dut_axil_arready,
    dut_axil_rvalid,
    dut_axil_rdata,
    dut_axil_rresp,
    dut_awvalid,
    dut_awid,
    dut_awaddr,
    dut_awlen,
    dut_awsize,
    dut_awburst,
    dut_awcache,
    dut_awprot,
    dut_wvalid,
    dut_wdata,
    dut_wstrb,
    dut_wlast,
    dut_bready,
    dut_arvalid,
    dut_arid,
    dut_araddr,
    dut_arlen,
    dut_arsize,
    dut_arburst,
    dut_arcache,
    dut_arprot,
    dut_rready,
    dut_key_req_valid,
    dut_key_req_id,
    dut_key_req_handle,
    dut_key_req_words,
    dut_key_in_ready,
    dut_key_out_valid,
    dut_key_out_id,
    dut_key_out_data,
    dut_key_out_last,
    dut_key_out_status
  };

  // TESTBENCH DRIVES
  logic axil_awvalid = 1'b0;
  logic [11:0] axil_awaddr = '0;
  logic axil_wvalid = 1'b0;
  logic [31:0] axil_wdata = '0;
  logic axil_bready = 1'b0;
  logic axil_arvalid = 1'b0;
  logic [11:0] axil_araddr = '0;
  logic axil_rready = 1'b0;
  logic awready = 1'b0;
  logic wready = 1'b0;
  logic bvalid = 1'b0;
  logic arready = 1'b0;
  logic rvalid = 1'b0;
  logic [127:0] rdata = '0;
  logic rlast = 1'b0;

  slx_top u_top (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .debug_en_i      (1'b0),
      .irq_o           (dut_irq),
      .s_axil_awvalid_i(axil_awvalid),
      .s_axil_awready_o(dut_axil_awready),
      .s_axil_awaddr_i (axil_awaddr),
      .s_axil_wvalid_i (axil_wvalid),
      .s_axil_wready_o (dut_axil_wready),
      .s_axil_wdata_i  (axil_wdata),
      .s_axil_wstrb_i  (4'hf),
      .s_axil_bvalid_o (dut_axil_bvalid),
      .s_axil_bready_i (axil_bready),
      .s_axil_bresp_o  (dut_axil_bresp),
      .s_axil_arvalid_i(axil_arvalid),
      .s_axil_arready_o(dut_axil_arready),
      .s_axil_araddr_i (axil_araddr),
      .s_axil_rvalid_o (dut_axil_rvalid),
      .s_axil_rready_i (axil_rready),
      .s_axil_rdata_o  (dut_axil_rdata),
      .s_axil_rresp_o  (dut_axil_rresp),
      .m_axi_awvalid_o (dut_awvalid),
      .m_axi_awready_i (awready),
      .m_axi_awid_o    (dut_awid),
      .m_axi_awaddr_o  (dut_awaddr),
      .m_axi_awlen_o   (dut_awlen),
      .m_axi_awsize_o  (dut_awsize),
      .m_axi_awburst_o (dut_awburst),
      .m_axi_awcache_o (dut_awcache),
      .m_axi_awprot_o  (dut_awprot),
      .m_axi_wvalid_o  (dut_wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_wdata_o   (dut_wdata),
      .m_axi_wstrb_o   (dut_wstrb),
      .m_axi_wlast_o   (dut_wlast),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (dut_bready),
      .m_axi_bid_i     (4'd0),
      .m_axi_bresp_i   (2'd0),
      .m_axi_arvalid_o (dut_arvalid),
      .m_axi_arready_i (arready),
      .m_axi_arid_o    (dut_arid),
      .m_axi_araddr_o  (dut_araddr),
      .m_axi_arlen_o   (dut_arlen),
      .m_axi_arsize_o  (dut_arsize),
      .m_axi_arburst_o (dut_arburst),
      .m_axi_arcache_o (dut_arcache),
      .m_axi_arprot_o  (dut_arprot),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (dut_rready),
      .m_axi_rid_i     (4'd0),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (2'd0),
      .m_axi_rlast_i   (rlast),
      .key_req_valid_o (dut_key_req_valid),
      .key_req_ready_i (1'b0),
      .key_req_id_o    (dut_key_req_id),
      .key_req_handle_o(dut_key_req_handle),
      .key_req_words_o (dut_key_req_words),
      .key_in_valid_i  (1'b0),
      .key_in_ready_o  (dut_key_in_ready),
      .key_in_id_i     (4'd0),
      .key_in_data_i   (64'd0),
      .key_in_last_i   (1'b0),
      .key_in_error_i  (1'b0),
      .key_out_valid_o (dut_key_out_valid),
      .key_out_ready_i (1'b0),
      .key_out_id_o    (dut_key_out_id),
      .key_out_data_o  (dut_key_out_data),
      .key_out_last_o  (dut_key_out_last),
      .key_out_status_o(dut_key_out_status)
  );

  // CONTROL OUTPUTS KNOWN
  // Checked from the second edge in reset to the end of the run.
  int unsigned errors = 0;
  logic check_known = 1'b0;
  wire [15:0] control = {
    irq,
    axil_awready,
    axil_wready,
    axil_bvalid,
    axil_arready,
    axil_rvalid,
    awvalid,
    wvalid,
    bready,
    arvalid,
    rready,
    key_req_valid,
    key_in_ready,
    key_out_valid,
    wvalid && wlast,
    axil_bvalid && axil_bresp[1]
  };

  always @(posedge clk) begin
    if (check_known && $isunknown(control)) begin
      errors++;
      if (errors < 10) begin
        $display("%t: control output unknown: %b", $time, control);
        $fflush();
      end
    end
  end

  // MEMORY
  logic [127:0] memory[MemoryBeats];

  function automatic int unsigned beat_index(input logic [63:0] address);
    return int'(address[14:4]);
  endfunction

  // READ CHANNEL
  logic [63:0] read_address;
  logic [ 7:0] read_left;

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
    end else if (rvalid) begin
      if (rready) begin
        if (rlast) begin
          rvalid  <= 1'b0;
          rlast   <= 1'b0;
          arready <= 1'b1;
        end else begin
          rdata <= memory[beat_index(read_address)];
          rlast <= read_left == 0;
          read_left <= read_left - 1'b1;
          read_address <= read_address + 16;
        end
      end
    end else if (arready && arvalid) begin
      arready <= 1'b0;
      rvalid <= 1'b1;
      rdata <= memory[beat_index(araddr)];
      rlast <= arlen == 0;
      read_left <= arlen - 1'b1;
      read_address <= araddr + 16;
    end else begin
      arready <= 1'b1;
    end
  end

  // WRITE CHANNEL
  logic [63:0] write_address;
  logic write_open = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      write_open <= 1'b0;
    end else if (bvalid) begin
      if (bready) begin
        bvalid  <= 1'b0;
        awready <= 1'b1;
      end
    end else if (write_open) begin
      if (wvalid) begin
        if (wstrb != 16'hffff) begin
          errors++;
          $display("%t: partial write strobe %h", $time, wstrb);
        end
        memory[beat_index(write_address)] <= wdata;
        write_address <= write_address + 16;
        if (wlast) begin
          write_open <= 1'b0;
          wready <= 1'b0;
          bvalid <= 1'b1;
        end
      end
    end else if (awready && awvalid) begin
      awready <= 1'b0;
      wready <= 1'b1;
      write_open <= 1'b1;
      write_address <= awaddr;
    end else begin
      awready <= 1'b1;
    end
  end

  // REGISTER ACCESS
  task automatic register_write(input logic [11:0] address, input logic [31:0] data);
    @(posedge clk);
    axil_awvalid <= 1'b1;
    axil_awaddr  <= address;
    axil_wvalid  <= 1'b1;
    axil_wdata   <= data;
    axil_bready  <= 1'b1;
    while (axil_awvalid || axil_wvalid) begin
      @(posedge clk);
      if (axil_awready) axil_awvalid <= 1'b0;
      if (axil_wready) axil_wvalid <= 1'b0;
    end
    while (!axil_bvalid) @(posedge clk);
    if (axil_bresp !== 2'b00) begin
      errors++;
      $display("%t: write of %h to %h answered %b", $time, data, address, axil_bresp);
    end
    axil_bready <= 1'b0;
  endtask

  task automatic register_read(input logic [11:0] address, output logic [31:0] data);
    @(posedge clk);
    axil_arvalid <= 1'b1;
    axil_araddr  <= address;
    axil_rready  <= 1'b1;
    @(posedge clk);
    while (!axil_arready) @(posedge clk);
    axil_arvalid <= 1'b0;
    while (!axil_rvalid) @(posedge clk);
    data = axil_rdata;
    if (axil_rresp !== 2'b00 || $isunknown(axil_rdata)) begin
      errors++;
      $display("%t: read of %h answered %b with %h", $time, address, axil_rresp, axil_rdata);
    end
    axil_rready <= 1'b0;
  endtask

  // EXPECTED VALUES
  logic [FieldBits-1:0] expected[6];

  // JOB
  logic [31:0] value;
  int unsigned cycles;

  initial begin
    $readmemh("dv/tests/cases/gate_xgcd_w128.hex", expected);
    foreach (expected[i]) begin
      if ($isunknown(expected[i])) begin
        errors++;
        $display("expected value %0d not read", i);
      end
    end
    for (int beat = 0; beat < MemoryBeats; beat++) memory[beat] = '0;

    // descriptor, ring index 0
    memory[beat_index(SqBase)] = {Tag, 32'd0, 16'd128, 16'h0001};
    memory[beat_index(SqBase)+1] = {32'd16, 32'd16, AAddr};
    memory[beat_index(SqBase)+2] = {ResAddr, BAddr};
    memory[beat_index(SqBase)+3] = {96'd0, 32'd96};
    memory[beat_index(AAddr)] = expected[0][127:0];
    memory[beat_index(BAddr)] = expected[1][127:0];

    // Reset from X
    repeat (2) @(posedge clk);
    check_known = 1'b1;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    progress("out of reset");

    // Wait for the clearing sweep
    cycles = 0;
    value  = '0;
    while (value[0] !== 1'b1 && cycles < TimeoutCycles) begin
      register_read(12'h00c, value);
      cycles += 4;
    end

    if (value[0] !== 1'b1) begin
      errors++;
      $display("STATUS.ready not set after %0d cycles", cycles);
    end
    progress("sweep done");

    // Context 0 with two-entry rings
    register_write(12'h100, SqBase[31:0]);
    register_write(12'h104, SqBase[63:32]);
    register_write(12'h108, CqBase[31:0]);
    register_write(12'h10c, CqBase[63:32]);
    register_write(12'h110, 32'h0000_0101);
    register_write(12'h124, 32'h0000_0101);

    // A run from X ends here, before the datapath is used.
    if ($test$plusargs("reset_only")) begin
      report();
      $finish;
    end

    register_write(12'h114, 32'd1);

    progress("job submitted");

    // Wait for the record
    cycles = 0;
    value  = '0;
    while (value[15:0] !== 16'd1 && cycles < TimeoutCycles) begin
      register_read(12'h120, value);
      cycles += 4;
    end
    if (value[15:0] !== 16'd1) begin
      errors++;
      $display("no completion record after %0d cycles", cycles);
    end

    // Record and result
    check_field("tag", {64'd0, memory[beat_index(CqBase)][63:0]}, {64'd0, Tag});
    check_field("index and status", {96'd0, memory[beat_index(CqBase)][87:64]}, '0);
    check_field("iterations", {96'd0, memory[beat_index(CqBase)][127:96]}, expected[5][127:0]);
    check_field("g low", memory[beat_index(ResAddr)], expected[2][127:0]);
    check_field("g high", memory[beat_index(ResAddr)+1], expected[2][255:128]);
    check_field("b_a low", memory[beat_index(ResAddr)+2], expected[3][127:0]);
    check_field("b_a high", memory[beat_index(ResAddr)+3], expected[3][255:128]);
    check_field("b_b low", memory[beat_index(ResAddr)+4], expected[4][127:0]);
    check_field("b_b high", memory[beat_index(ResAddr)+5], expected[4][255:128]);

    report();
    $finish;
  end

  task automatic report();
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed (%0d errors)", errors);
    $fflush();
  endtask

  // Output is flushed at once, because the run is long and may be stopped.
  task automatic progress(input string step);
    $display("%t: %s, %0d errors", $time, step, errors);
    $fflush();
  endtask

  task automatic check_field(input string name, input logic [127:0] seen,
                             input logic [127:0] wanted);
    if (seen !== wanted) begin
      errors++;
      $display("%s: %h, expected %h", name, seen, wanted);
    end
  endtask

endmodule
