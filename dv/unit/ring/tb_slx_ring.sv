// Unit testbench of slx_regs and slx_ring with a memory model and a completion stand-in.
`timescale 1ns / 1ps

module tb_slx_ring
  import slx_pkg::*;
  import slx_axi_pkg::*;
  import slx_core_pkg::*;
#(
    parameter int unsigned W = 1024,
    parameter int unsigned NUM_CORES = 2,
    parameter int unsigned NUM_CTX = 4,
    parameter int unsigned Seed = 1
);

  localparam int unsigned CreditJobs = 4 * NUM_CORES;

  if (NUM_CTX < 4) begin : gen_ctx_check
    $fatal(1, "tb_slx_ring: the cases need at least four contexts");
  end
  localparam int unsigned CtxLast = NUM_CTX - 1;  // second context of the two-context cases

  // REGISTER OFFSETS
  localparam int unsigned Release = 1;  // CONFIG[31:28]
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegConfig = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqMask = 12'h014;
  localparam logic [11:0] RegCoalCount = 12'h018;
  localparam logic [11:0] RegCoalTimeout = 12'h01C;
  localparam logic [11:0] RegKeyTimeout = 12'h020;
  localparam logic [11:0] RegJobsDone = 12'h030;
  localparam logic [11:0] RegJobsError = 12'h034;
  localparam logic [11:0] RegCycles = 12'h040;
  localparam logic [11:0] RegBusy0 = 12'h044;
  localparam logic [11:0] RegSqBaseLo = 12'h00;
  localparam logic [11:0] RegSqBaseHi = 12'h04;
  localparam logic [11:0] RegCqBaseLo = 12'h08;
  localparam logic [11:0] RegCqBaseHi = 12'h0C;
  localparam logic [11:0] RegRingSize = 12'h10;
  localparam logic [11:0] RegSqTail = 12'h14;
  localparam logic [11:0] RegSqHead = 12'h18;
  localparam logic [11:0] RegCqHead = 12'h1C;
  localparam logic [11:0] RegCqTail = 12'h20;
  localparam logic [11:0] RegCtxCtrl = 12'h24;
  localparam logic [11:0] RegCtxStatus = 12'h28;
  localparam logic [11:0] RegDbgCtrl = 12'h800;
  localparam logic [11:0] RegDbgStatus = 12'h804;
  localparam logic [11:0] RegDbgSelect = 12'h808;
  localparam logic [11:0] RegDbgData = 12'h80C;

  // DESCRIPTOR KINDS
  typedef enum int {
    KIND_VALID,
    KIND_RESERVED,
    KIND_OPCODE,
    KIND_WIDTH,
    KIND_BUFFER,
    KIND_SECRET,
    KIND_READ_ERROR,
    KIND_MIXED,
    KIND_LONG
  } kind_e;

  localparam longint unsigned LongTag = 64'h4C4F_4E47_4A4F_4221;

  // CLOCK, RESET AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic sweep_done = 1'b0;
  logic debug_en = 1'b0;

  always #1 clk = ~clk;

  axil_req_t                       axil_req;
  axil_rsp_t                       axil_rsp;
  slx_ctx_cfg_t    [  NUM_CTX-1:0] cfg;
  slx_ctx_status_t [  NUM_CTX-1:0] status;
  logic            [  NUM_CTX-1:0] abort_req;
  logic            [  NUM_CTX-1:0] bad_pointer;
  logic            [  NUM_CTX-1:0] abort;
  logic                            rd_req_valid;
  dma_rd_req_t                     rd_req;
  logic                            rd_req_ready;
  logic                            rd_beat_valid;
  dma_rd_beat_t                    rd_beat;
  logic            [NUM_CORES-1:0] disp_valid;
  slx_job_t                        disp_job;
  logic            [NUM_CORES-1:0] disp_ready;
  logic                            err_valid;
  slx_job_t                        err_job;
  logic                            err_ready;
  logic                            notice_valid;
  logic            [  CtxBits-1:0] notice_ctx;
  logic                            record_error_valid;
  logic            [  CtxBits-1:0] record_error_ctx;
  logic            [NUM_CORES-1:0] core_busy;
  logic                            count_done;
  logic                            count_error;
  logic            [          7:0] coal_count;
  logic            [         15:0] coal_timeout;
  logic            [         31:0] key_timeout;
  logic                            lock;
  logic                            irq;
  logic            [NUM_CORES-1:0] halted;
  logic            [NUM_CORES-1:0] secret_offer;
  logic            [NUM_CORES-1:0] core_secret;
  slx_dbg_req_t    [NUM_CORES-1:0] dbg_req;
  logic            [  NUM_CTX-1:0] irq_event = '0;
  logic            [NUM_CORES-1:0] cancel_valid;
  slx_job_t        [NUM_CORES-1:0] cancel_job;
  logic            [NUM_CORES-1:0] cancel_ready;

  assign secret_offer = disp_job.secret ? disp_valid : '0;

  slx_regs #(
      .W        (W),
      .NUM_CORES(NUM_CORES),
      .NUM_CTX  (NUM_CTX)
  ) u_regs (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .axil_req_i    (axil_req),
      .axil_rsp_o    (axil_rsp),
      .cfg_o         (cfg),
      .status_i      (status),
      .abort_o       (abort_req),
      .bad_pointer_o (bad_pointer),
      .irq_done_i    (irq_event),
      .irq_error_i   ('0),
      .count_done_i  (count_done),
      .count_error_i (count_error),
      .count_fault_i (1'b0),
      .count_rerun_i (1'b0),
      .core_busy_i   (core_busy),
      .sweep_done_i  (sweep_done),
      .debug_en_i    (debug_en),
      .key_dropped_i (1'b0),
      .core_secret_i (core_secret),
      .secret_offer_i(secret_offer),
      .dbg_req_o     (dbg_req),
      .dbg_rsp_i     ('0),
      .core_halted_o (halted),
      .coal_count_o  (coal_count),
      .coal_timeout_o(coal_timeout),
      .key_timeout_o (key_timeout),
      .lock_o        (lock),
      .irq_o         (irq)
  );

  slx_ring #(
      .W        (W),
      .NUM_CORES(NUM_CORES),
      .NUM_CTX  (NUM_CTX)
  ) u_ring (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_i               (cfg),
      .status_o            (status),
      .abort_req_i         (abort_req),
      .bad_pointer_i       (bad_pointer),
      .sweep_done_i        (sweep_done),
      .abort_o             (abort),
      .rd_req_valid_o      (rd_req_valid),
      .rd_req_o            (rd_req),
      .rd_req_ready_i      (rd_req_ready),
      .rd_beat_valid_i     (rd_beat_valid),
      .rd_beat_i           (rd_beat),
      .disp_valid_o        (disp_valid),
      .disp_job_o          (disp_job),
      .disp_ready_i        (disp_ready),
      .core_halted_i       (halted),
      .cancel_valid_i      (cancel_valid),
      .cancel_job_i        (cancel_job),
      .cancel_ready_o      (cancel_ready),
      .err_valid_o         (err_valid),
      .err_job_o           (err_job),
      .err_ready_i         (err_ready),
      .notice_valid_i      (notice_valid),
      .notice_ctx_i        (notice_ctx),
      .record_error_valid_i(record_error_valid),
      .record_error_ctx_i  (record_error_ctx)
  );

  ring_mem #(
      .Seed(Seed)
  ) u_mem (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .rd_req_valid_i (rd_req_valid),
      .rd_req_i       (rd_req),
      .rd_req_ready_o (rd_req_ready),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_o      (rd_beat)
  );

  ring_sink #(
      .NUM_CORES(NUM_CORES),
      .NUM_CTX  (NUM_CTX),
      .Seed     (Seed)
  ) u_sink (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .disp_valid_i        (disp_valid),
      .disp_job_i          (disp_job),
      .disp_ready_o        (disp_ready),
      .err_valid_i         (err_valid),
      .err_job_i           (err_job),
      .err_ready_o         (err_ready),
      .abort_i             (abort),
      .cancel_valid_o      (cancel_valid),
      .cancel_job_o        (cancel_job),
      .cancel_ready_i      (cancel_ready),
      .notice_valid_o      (notice_valid),
      .notice_ctx_o        (notice_ctx),
      .record_error_valid_o(record_error_valid),
      .record_error_ctx_o  (record_error_ctx),
      .core_busy_o         (core_busy),
      .core_secret_o       (core_secret),
      .count_done_o        (count_done),
      .count_error_o       (count_error)
  );

  // RANDOM NUMBERS
  int unsigned rng = 32'hC0FF_EE00 ^ Seed;

  function automatic int unsigned random_below(int unsigned bound);
    int unsigned value = tb_util_pkg::xorshift32(rng);
    return (bound == 0) ? 0 : value % bound;
  endfunction

  function automatic longint unsigned random64();
    return {32'(random_below(32'hFFFF_FFFF)), 32'(random_below(32'hFFFF_FFFF))};
  endfunction

  // CHECKS
  int unsigned errors = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("FAIL [%0d] %s", cycle, message);
    end
  endfunction

  // REGISTER DRIVER
  initial axil_req = '0;


  // Accesses are queued and performed by one driver process, so the bus code exists once.
  typedef struct {
    bit          write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    bit          checked;        // compare the response below
    axi_resp_e   expected_resp;
    logic [31:0] expected_data;
    logic [31:0] mask;
    string       what;
  } access_t;

  access_t access_queue[$];
  int unsigned access_issued = 0;
  int unsigned access_done = 0;
  logic [31:0] access_data[int unsigned];
  axi_resp_e access_resp[int unsigned];

  task automatic reg_access(input access_t access, output logic [31:0] read_data,
                            output axi_resp_e resp);
    int unsigned id;
    id = access_issued++;
    access_queue.push_back(access);
    wait (access_done > id);
    read_data = access_data[id];
    resp = access_resp[id];
    access_data.delete(id);
    access_resp.delete(id);
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, output axi_resp_e resp,
                           input logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    reg_access(
        '{
            write: 1,
            addr: addr,
            data: data,
            strb: strb,
            checked: 0,
            expected_resp: RESP_OKAY,
            expected_data: 0,
            mask: 0,
            what: ""
        },
        unused, resp);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          output axi_resp_e resp);
    reg_access(
        '{
            write: 0,
            addr: addr,
            data: 0,
            strb: 4'hF,
            checked: 0,
            expected_resp: RESP_OKAY,
            expected_data: 0,
            mask: 0,
            what: ""
        },
        data, resp);
  endtask

  task automatic write_expect(input logic [11:0] addr, input logic [31:0] data,
                              input axi_resp_e expected, input string what);
    logic [31:0] unused_data;
    axi_resp_e unused_resp;
    reg_access(
        '{
            write: 1,
            addr: addr,
            data: data,
            strb: 4'hF,
            checked: 1,
            expected_resp: expected,
            expected_data: 0,
            mask: 0,
            what: what
        },
        unused_data, unused_resp);
  endtask

  task automatic read_expect(input logic [11:0] addr, input logic [31:0] expected,
                             input logic [31:0] mask, input axi_resp_e expected_resp,
                             input string what);
    logic [31:0] unused_data;
    axi_resp_e unused_resp;
    reg_access(
        '{
            write: 0,
            addr: addr,
            data: 0,
            strb: 4'hF,
            checked: 1,
            expected_resp: expected_resp,
            expected_data: expected,
            mask: mask,
            what: what
        },
        unused_data, unused_resp);
  endtask

  function automatic void check_access(input access_t access, input logic [31:0] data,
                                       input axi_resp_e resp);
    if (!access.checked) return;
    if (access.write) begin
      check(resp == access.expected_resp, $sformatf(
            "%s: write %03h = %08h answered %s", access.what, access.addr, access.data, resp.name()
            ));
    end else begin
      check(
          resp == access.expected_resp &&
            (data & access.mask) == (access.expected_data & access.mask),
          $sformatf(
          "%s: read %03h = %08h %s, expected %08h %s",
          access.what,
          access.addr,
          data,
          resp.name(),
          access.expected_data & access.mask,
          access.expected_resp.name()
          ));
    end
  endfunction

  initial begin : driver
    access_t access;
    int unsigned aw_delay;
    int unsigned w_delay;
    bit aw_done;
    bit w_done;
    int unsigned wait_count;
    forever begin
      wait (access_queue.size() != 0);
      access = access_queue.pop_front();
      if (access.write) begin
        aw_delay = random_below(3);
        w_delay = random_below(3);
        aw_done = 0;
        w_done = 0;
        wait_count = 0;
        while (!(aw_done && w_done)) begin
          axil_req.aw_valid <= !aw_done && wait_count >= aw_delay;
          axil_req.aw_addr  <= access.addr;
          axil_req.w_valid  <= !w_done && wait_count >= w_delay;
          axil_req.w_data   <= access.data;
          axil_req.w_strb   <= access.strb;
          @(posedge clk);
          if (axil_req.aw_valid && axil_rsp.aw_ready) aw_done = 1;
          if (axil_req.w_valid && axil_rsp.w_ready) w_done = 1;
          wait_count++;
        end
        axil_req.aw_valid <= 1'b0;
        axil_req.w_valid  <= 1'b0;
        axil_req.b_ready  <= 1'b1;
        do @(posedge clk); while (!(axil_rsp.b_valid && axil_req.b_ready));
        access_resp[access_done] = axil_rsp.b_resp;
        access_data[access_done] = '0;
        check_access(access, '0, axil_rsp.b_resp);
        axil_req.b_ready <= 1'b0;
      end else begin
        axil_req.ar_valid <= 1'b1;
        axil_req.ar_addr  <= access.addr;
        do @(posedge clk); while (!(axil_req.ar_valid && axil_rsp.ar_ready));
        axil_req.ar_valid <= 1'b0;
        axil_req.r_ready  <= 1'b1;
        do @(posedge clk); while (!(axil_rsp.r_valid && axil_req.r_ready));
        access_data[access_done] = axil_rsp.r_data;
        access_resp[access_done] = axil_rsp.r_resp;
        check_access(access, axil_rsp.r_data, axil_rsp.r_resp);
        axil_req.r_ready <= 1'b0;
      end
      access_done++;
    end
  end

  function automatic logic [11:0] ctx_reg(input int unsigned c, input logic [11:0] offset);
    return 12'h100 + 12'(c * 64) + offset;
  endfunction

  task automatic wait_cycles(input int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // SOFTWARE VIEW OF THE RINGS
  longint unsigned sq_base[NUM_CTX];
  int unsigned sq_log2[NUM_CTX];
  int unsigned cq_log2[NUM_CTX];
  int unsigned sw_tail[NUM_CTX];
  logic [511:0] posted[int unsigned];  // by ctx * 65536 + index
  slx_status_e expected[int unsigned];
  longint unsigned expected_tag[int unsigned];
  int unsigned open_count[NUM_CTX];  // posted descriptors without a record
  int unsigned next_record[NUM_CTX];
  int unsigned next_fetch[NUM_CTX];
  int unsigned record_count[NUM_CTX];
  int unsigned fetch_count[NUM_CTX];
  int unsigned dispatch_count[NUM_CTX];
  longint dispatch_last[NUM_CTX];
  bit aborted_ok[NUM_CTX];
  int unsigned pick_log[$];
  int unsigned max_outstanding[NUM_CTX];
  int unsigned error_records = 0;
  bit watch_active[NUM_CTX];  // context must stay ACTIVE
  int unsigned secret_on_core0 = 0;
  int unsigned secret_elsewhere = 0;
  int unsigned late_offers = 0;  // secret job offered to core 0 as its halt is written
  int unsigned late_picks = 0;  // secret job kept off core 0 by a halt being written
  int unsigned irq_meets = 0;
  int unsigned passed_offers = 0;  // a newer record-path entry shows beside an offer
  int unsigned disp_log[$];  // context of every dispatch
  longint abort_start[NUM_CTX];
  int unsigned last_abort_cycles[NUM_CTX];
  int unsigned core_dispatches[NUM_CORES];
  logic [NUM_CORES-1:0] halted_q = '0;
  logic [NUM_CORES-1:0] offer_open_q = '0;  // an offer was waiting at the end of the cycle

  function automatic int unsigned sq_mask(input int unsigned c);
    return (2 << sq_log2[c]) - 1;
  endfunction

  function automatic int unsigned cq_mask(input int unsigned c);
    return (2 << cq_log2[c]) - 1;
  endfunction

  // Spec rules written out independently of the RTL check.
  function automatic slx_status_e expect_status(input logic [511:0] d);
    int unsigned opcode;
    int unsigned width;
    int unsigned operand_bytes;
    int unsigned field_bytes;
    bit secret;
    opcode = d[3:0];
    secret = d[5];
    width  = d[27:16];
    if (d[15:7] != 0 || d[31:28] != 0 || d[511:416] != 0) return ST_RESERVED_SET;
    if (opcode != 1 && opcode != 2) return ST_BAD_OPCODE;
    if (width < 64 || width > W) return ST_BAD_WIDTH;
    operand_bytes = 16 * ((width + 127) / 128);
    field_bytes   = 16 * ((width + 2 + 127) / 128);
    if (!secret) begin
      if (d[131:128] != 0 || d[259:256] != 0 || d[323:320] != 0) return ST_BAD_BUFFER;
      if (d[223:192] < operand_bytes || d[255:224] < operand_bytes) return ST_BAD_BUFFER;
      if (d[415:384] < (opcode == 2 ? field_bytes : 3 * field_bytes)) return ST_BAD_BUFFER;
    end
    return ST_DONE;
  endfunction

  function automatic logic [511:0] make_desc(input kind_e kind_in);
    logic [511:0] d;
    int unsigned width;
    int unsigned opcode;
    int unsigned operand_bytes;
    int unsigned result_bytes;
    kind_e kind;
    kind = kind_in;
    width = 64 + random_below(W - 63);
    opcode = 1 + random_below(2);
    operand_bytes = 16 * ((width + 127) / 128);
    result_bytes = 16 * ((width + 2 + 127) / 128) * (opcode == 2 ? 1 : 3);
    d = '0;
    d[3:0] = 4'(opcode);
    d[4] = random_below(2) == 1;
    d[6] = random_below(2) == 1;
    d[27:16] = 12'(width);
    d[63:32] = 32'(random_below(32'hFFFF_FFFF));
    d[127:64] = random64();
    d[191:128] = random64() & ~64'hF;
    d[223:192] = 32'(operand_bytes + 16 * random_below(3));
    d[255:224] = 32'(operand_bytes + 16 * random_below(3));
    d[319:256] = random64() & ~64'hF;
    d[383:320] = random64() & ~64'hF;
    d[415:384] = 32'(result_bytes + random_below(40));
    unique case (kind)
      KIND_RESERVED: begin
        unique case (random_below(
            3
        ))
          0: d[7+random_below(9)] = 1'b1;
          1: d[28+random_below(4)] = 1'b1;
          default: d[416+random_below(96)] = 1'b1;
        endcase
        if (random_below(2) == 1) d[3:0] = 4'(3 + random_below(13));
      end
      KIND_OPCODE: begin
        d[3:0] = (random_below(2) == 1) ? 4'd0 : 4'(3 + random_below(13));
        if (random_below(2) == 1) d[27:16] = 12'(random_below(64));
      end
      KIND_WIDTH: begin
        d[27:16] = (random_below(2) == 1) ? 12'(random_below(64)) :
            12'(W + 1 + random_below(4095 - W));
        if (random_below(2) == 1) d[131:128] = 4'h8;
      end
      KIND_BUFFER: begin
        unique case (random_below(
            7
        ))
          0: d[131:128] = 4'(1 + random_below(15));
          1: d[259:256] = 4'(1 + random_below(15));
          2: d[323:320] = 4'(1 + random_below(15));
          3: d[223:192] = 32'(random_below(operand_bytes));
          4: d[255:224] = 32'(random_below(operand_bytes));
          5: d[415:384] = 32'(random_below(result_bytes));
          default: d[223:192] = '0;
        endcase
      end
      KIND_SECRET: begin
        d[5] = 1'b1;
        if (random_below(2) == 1) d[131:128] = 4'h4;
        if (random_below(2) == 1) d[415:384] = '0;
      end
      KIND_LONG: d[127:64] = LongTag;
      default:   ;
    endcase
    return d;
  endfunction

  task automatic setup_ctx(input int unsigned c, input int unsigned sq_bits,
                           input int unsigned cq_bits, input int unsigned weight);
    // Rings sit just below a 4 GiB boundary so the fetch address carries into the high word.
    sq_base[c] = 64'h0000_0001_0000_0000 - 64'h400 + 64'(c) * 64'h0010_0000;
    sq_log2[c] = sq_bits;
    cq_log2[c] = cq_bits;
    write_expect(ctx_reg(c, RegSqBaseLo), sq_base[c][31:0], RESP_OKAY, "sq base lo");
    write_expect(ctx_reg(c, RegSqBaseHi), sq_base[c][63:32], RESP_OKAY, "sq base hi");
    write_expect(ctx_reg(c, RegCqBaseLo), 32'h8000_0000 + 32'(c * 32'h1_0000), RESP_OKAY,
                 "cq base lo");
    write_expect(ctx_reg(c, RegRingSize), 32'(sq_bits) | (32'(cq_bits) << 8), RESP_OKAY,
                 "ring size");
    enable_ctx(c, weight);
  endtask

  task automatic enable_ctx(input int unsigned c, input int unsigned weight);
    u_sink.restart(c);
    u_sink.cq_mask[c] = IndexBits'(cq_mask(c));
    write_expect(ctx_reg(c, RegCtxCtrl), 32'h1 | (32'(weight) << 8), RESP_OKAY, "enable");
    sw_tail[c] = 0;
    next_record[c] = 0;
    next_fetch[c] = 0;
    record_count[c] = 0;
    fetch_count[c] = 0;
    dispatch_count[c] = 0;
    aborted_ok[c] = 0;
  endtask

  // The state follows the enable write by a cycle, so watching starts a little later.
  task automatic watch(input int unsigned c);
    wait_cycles(2);
    watch_active[c] = 1;
  endtask

  // Descriptors are written by one service process, so their generation code exists once.
  typedef struct {
    int unsigned c;
    int unsigned n;
    kind_e       kind;
  } post_t;

  post_t post_queue[$];
  int unsigned post_issued = 0;
  int unsigned post_done = 0;

  task automatic post(input int unsigned c, input int unsigned n, input kind_e kind,
                      input bit ring = 1);
    int unsigned id;
    id = post_issued++;
    post_queue.push_back('{c: c, n: n, kind: kind});
    wait (post_done > id);
    if (ring) write_expect(ctx_reg(c, RegSqTail), sw_tail[c], RESP_OKAY, "doorbell");
  endtask

  initial begin : poster
    post_t request;
    forever begin
      wait (post_queue.size() != 0);
      request = post_queue.pop_front();
      for (int unsigned i = 0; i < request.n; i++) begin
        int unsigned c;
        int unsigned key;
        int unsigned slot;
        logic [511:0] d;
        longint unsigned beat_address;
        kind_e actual;
        c = request.c;
        actual = (request.kind == KIND_MIXED) ? kind_e'(random_below(7)) : request.kind;
        d = make_desc(actual);
        key = c * 65536 + sw_tail[c];
        slot = sw_tail[c] & ((1 << sq_log2[c]) - 1);
        beat_address = (sq_base[c] + 64'(slot) * 64) >> 4;
        for (int unsigned b = 0; b < 4; b++) begin
          u_mem.mem[beat_address+b] = d[128*b+:128];
          u_mem.bad.delete(beat_address + b);
        end
        posted[key] = d;
        expected[key] = expect_status(d);
        expected_tag[key] = d[127:64];
        if (actual == KIND_READ_ERROR) begin
          u_mem.bad[beat_address+random_below(4)] = 1;
          expected[key] = ST_DESC_ERROR;
          expected_tag[key] = 0;
        end
        open_count[c]++;
        sw_tail[c] = (sw_tail[c] + 1) & sq_mask(c);
      end
      post_done++;
    end
  end

  task automatic wait_records(input int unsigned c, input int unsigned limit, input string what);
    int unsigned spent;
    spent = 0;
    while (open_count[c] != 0 && spent < limit) begin
      @(posedge clk);
      spent++;
    end
    check(open_count[c] == 0, $sformatf(
          "%s: context %0d still has %0d descriptors open", what, c, open_count[c]));
  endtask

  task automatic wait_idle(input int unsigned c, input int unsigned limit, input string what);
    int unsigned spent;
    spent = 0;
    while (!status[c].idle && spent < limit) begin
      @(posedge clk);
      spent++;
    end
    check(status[c].idle, $sformatf("%s: context %0d not idle", what, c));
  endtask

  // MONITORS
  always @(posedge clk) begin
    if (rst_n) begin
      if (rd_req_valid && rd_req_ready) begin
        int unsigned c;
        int unsigned index;
        int unsigned key;
        longint unsigned offset;
        c = rd_req.tag;
        offset = rd_req.addr - sq_base[c];
        index = next_fetch[c];
        key = c * 65536 + index;
        check(offset == 64'(index & ((1 << sq_log2[c]) - 1)) * 64, $sformatf(
              "fetch of context %0d at offset %0h, expected index %0d", c, offset, index));
        check(posted.exists(key), $sformatf("fetch of unposted index %0d of context %0d", index, c
              ));
        next_fetch[c] = (index + 1) & sq_mask(c);
        fetch_count[c]++;
        pick_log.push_back(c);
      end

      if (|(disp_valid & disp_ready)) begin
        int unsigned key;
        key = disp_job.ctx * 65536 + disp_job.sq_index;
        check(posted.exists(key) && expected[key] == ST_DONE, $sformatf(
              "dispatch of context %0d index %0d not expected", disp_job.ctx, disp_job.sq_index));
        if (posted.exists(key)) begin
          check(
              disp_job.tag == posted[key][127:64] && disp_job.a_addr == posted[key][191:128] &&
                disp_job.b_addr == posted[key][319:256] &&
                disp_job.res_addr == posted[key][383:320] &&
                disp_job.width == posted[key][27:16] && disp_job.opcode == posted[key][3:0] &&
                disp_job.ct == posted[key][4] && disp_job.irq == posted[key][6] &&
                disp_job.key_handle == posted[key][63:32] &&
                disp_job.secret == posted[key][5] && !disp_job.key_valid,
              $sformatf(
              "dispatched fields of context %0d index %0d", disp_job.ctx, disp_job.sq_index));
        end
        dispatch_count[disp_job.ctx]++;
        disp_log.push_back(disp_job.ctx);
        dispatch_last[disp_job.ctx] = cycle;
        for (int unsigned k = 0; k < NUM_CORES; k++) begin
          if (disp_valid[k] && disp_ready[k] && disp_job.secret) begin
            check(!dbg_req[k].halt, $sformatf("secret job staged on halted core %0d", k));
            if (k == 0) secret_on_core0++;
            else secret_elsewhere++;
          end
        end
      end

      if (err_valid && err_ready) begin
        int unsigned key;
        key = err_job.ctx * 65536 + err_job.sq_index;
        check(posted.exists(key
              ) && (err_job.status == expected[key] ||
                    (aborted_ok[err_job.ctx] && err_job.status == ST_ABORTED)),
              $sformatf(
              "error path: context %0d index %0d status %s",
              err_job.ctx,
              err_job.sq_index,
              err_job.status.name()
              ));
      end

      if (u_regs.u_dbg.halt_early[0]) begin
        if (secret_offer[0] && !core_secret[0]) late_offers++;
        if (u_ring.pop_to_disp && u_ring.fetched_disp_job.secret) late_picks++;
      end
      if (|(u_regs.irq_set & u_regs.irq_clear)) irq_meets++;
      if (|disp_valid && err_valid && err_job.ctx == disp_job.ctx) begin
        int unsigned ahead;
        ahead = (err_job.seq - disp_job.seq) & cq_mask(disp_job.ctx);
        if (ahead != 0 && ahead <= (1 << cq_log2[disp_job.ctx])) passed_offers++;
      end

      // The core of an offer is picked in the cycle before it shows.
      for (int unsigned k = 0; k < NUM_CORES; k++) begin
        if (disp_valid[k] && !offer_open_q[k]) begin
          check(!halted_q[k], $sformatf("job offered to core %0d while its halt bit was set", k));
        end
        if (disp_valid[k] && disp_ready[k]) core_dispatches[k]++;
      end
      halted_q <= halted;

      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        if (abort[c] && abort_start[c] < 0) abort_start[c] = cycle;
        if (!abort[c] && abort_start[c] >= 0) begin
          last_abort_cycles[c] = int'(cycle - abort_start[c]);
          abort_start[c] = -1;
        end
      end
      offer_open_q <= disp_valid & ~disp_ready;

      for (int unsigned c = 0; c < NUM_CTX; c++) begin
        int unsigned outstanding;
        if (watch_active[c] && status[c].state != CTX_ACTIVE) begin
          check(0, $sformatf("context %0d left ACTIVE for %s", c, status[c].state.name()));
          watch_active[c] = 0;
        end
        outstanding = (status[c].cq_reserved - status[c].cq_tail) & cq_mask(c);
        if (status[c].state != CTX_DISABLED && outstanding > max_outstanding[c]) begin
          max_outstanding[c] = outstanding;
        end
      end

      while (u_sink.records.size() != 0) begin
        ring_pkg::record_t record;
        int unsigned key;
        record = u_sink.records.pop_front();
        key = record.ctx * 65536 + record.sq_index;
        check(record.sq_index == next_record[record.ctx], $sformatf(
              "record of context %0d has index %0d, expected %0d",
              record.ctx,
              record.sq_index,
              next_record[record.ctx]
              ));
        check(record.seq == (record_count[record.ctx] & cq_mask(record.ctx)), $sformatf(
              "record of context %0d in slot %0d, expected %0d",
              record.ctx,
              record.seq,
              record_count[record.ctx] & cq_mask(
                  record.ctx
              )
              ));
        if (posted.exists(key)) begin
          check(
              record.status == expected[key] ||
                (aborted_ok[record.ctx] && record.status == ST_ABORTED),
              $sformatf(
              "record of context %0d index %0d status %s, expected %s",
              record.ctx,
              record.sq_index,
              record.status.name(),
              expected[key].name()
              ));
          check(record.tag == expected_tag[key], $sformatf(
                "record of context %0d index %0d tag %h", record.ctx, record.sq_index, record.tag));
          posted.delete(key);
          open_count[record.ctx]--;
        end else begin
          check(0, $sformatf(
                "record of context %0d for unposted index %0d", record.ctx, record.sq_index));
        end
        if (record.status != ST_DONE) error_records++;
        next_record[record.ctx] = (record.sq_index + 1) & sq_mask(record.ctx);
        record_count[record.ctx]++;
      end
    end
  end

  // No port accepts a transfer in reset or in the first cycle after it.
  int unsigned since_reset = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
    end else begin
      since_reset <= since_reset + 1;
      if (since_reset == 0) begin
        check(
            !axil_rsp.aw_ready && !axil_rsp.w_ready && !axil_rsp.ar_ready && !rd_req_valid &&
              disp_valid == '0 && !err_valid,
            "port ready or valid in the first cycle after reset");
      end
    end
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      check(
          !axil_rsp.aw_ready && !axil_rsp.w_ready && !axil_rsp.ar_ready &&
            !axil_rsp.b_valid && !axil_rsp.r_valid && !rd_req_valid && disp_valid == '0 &&
            !err_valid,
          "port ready or valid during reset");
    end
  end

  // RESET SEQUENCE
  int unsigned sweep_cycles = 8;

  task automatic apply_reset(input int unsigned hold);
    #0.3 rst_n = 1'b0;
    sweep_done = 1'b0;
    axil_req   = '0;
    wait_cycles(hold);
    posted.delete();
    expected.delete();
    expected_tag.delete();
    pick_log.delete();
    disp_log.delete();
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      abort_start[c] = -1;
      last_abort_cycles[c] = 0;
    end
    for (int unsigned k = 0; k < NUM_CORES; k++) core_dispatches[k] = 0;
    error_records = 0;
    u_mem.mem.delete();
    u_mem.bad.delete();
    u_mem.read_log.delete();
    u_sink.records.delete();
    for (int unsigned c = 0; c < NUM_CTX; c++) begin
      open_count[c] = 0;
      next_record[c] = 0;
      next_fetch[c] = 0;
      record_count[c] = 0;
      fetch_count[c] = 0;
      dispatch_count[c] = 0;
      aborted_ok[c] = 0;
      max_outstanding[c] = 0;
      watch_active[c] = 0;
      sw_tail[c] = 0;
      sq_log2[c] = 12;
      cq_log2[c] = 12;
      sq_base[c] = 0;
    end
    @(posedge clk);
    rst_n <= 1'b1;
    fork
      begin
        wait_cycles(sweep_cycles);
        sweep_done <= 1'b1;
      end
    join_none
  endtask

  task automatic default_knobs();
    u_mem.latency_min = 2;
    u_mem.latency_max = 20;
    u_mem.ready_pct = 80;
    u_mem.gap_pct = 10;
    u_sink.ready_pct = 80;
    u_sink.hold_cores = 0;
    u_sink.staging = 0;
    u_sink.run_min = 1;
    u_sink.run_max = 8;
    u_sink.long_tag = LongTag;
    u_sink.long_cycles = 3000;
    u_sink.err_ready_pct = 80;
    u_sink.notice_pct = 80;
    sweep_cycles = 8;
    debug_en = 1'b1;
  endtask

  task automatic start_case(input int unsigned sweep = 8);
    default_knobs();
    sweep_cycles = sweep;
    apply_reset(3);
    wait_cycles(2);
  endtask

  task automatic end_case(input string name, input int unsigned errors_before);
    check(u_mem.protocol_errors == 0, "memory model saw a bad request");
    check(u_sink.errors == 0, "completion stand-in saw a duplicate");
    u_mem.protocol_errors = 0;
    u_sink.errors = 0;
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  `include "ring_cases.svh"

  // CASE SEQUENCE
  // Each case runs in its own process, which keeps the generated code of each one small.
  int unsigned case_now = 0;
  int unsigned case_finished = 0;

  initial begin : run_doorbell_fetch
    int unsigned errors_before;
    wait (case_now == 1);
    errors_before = errors;
    start_case(8);
    case_doorbell_fetch();
    end_case("doorbell_fetch", errors_before);
    case_finished = 1;
  end

  initial begin : run_validation
    int unsigned errors_before;
    wait (case_now == 2);
    errors_before = errors;
    start_case(8);
    case_validation();
    end_case("validation", errors_before);
    case_finished = 2;
  end

  initial begin : run_round_robin_fairness
    int unsigned errors_before;
    wait (case_now == 3);
    errors_before = errors;
    start_case(600);
    case_fairness();
    end_case("round_robin_fairness", errors_before);
    case_finished = 3;
  end

  initial begin : run_full_completion_ring
    int unsigned errors_before;
    wait (case_now == 4);
    errors_before = errors;
    start_case(8);
    case_cq_full();
    end_case("full_completion_ring", errors_before);
    case_finished = 4;
  end

  initial begin : run_credits
    int unsigned errors_before;
    wait (case_now == 5);
    errors_before = errors;
    start_case(8);
    case_credits();
    end_case("credits", errors_before);
    case_finished = 5;
  end

  initial begin : run_bad_pointers
    int unsigned errors_before;
    wait (case_now == 6);
    errors_before = errors;
    start_case(8);
    case_bad_pointers();
    end_case("bad_pointers", errors_before);
    case_finished = 6;
  end

  initial begin : run_registers
    int unsigned errors_before;
    wait (case_now == 7);
    errors_before = errors;
    start_case(8);
    case_registers();
    end_case("registers", errors_before);
    case_finished = 7;
  end

  initial begin : run_lock
    int unsigned errors_before;
    wait (case_now == 8);
    errors_before = errors;
    start_case(200);
    case_lock();
    end_case("lock", errors_before);
    case_finished = 8;
  end

  initial begin : run_abort
    int unsigned errors_before;
    wait (case_now == 9);
    errors_before = errors;
    start_case(8);
    case_abort();
    end_case("abort", errors_before);
    case_finished = 9;
  end

  initial begin : run_drain_and_disable
    int unsigned errors_before;
    wait (case_now == 10);
    errors_before = errors;
    start_case(8);
    case_drain_disable();
    end_case("drain_and_disable", errors_before);
    case_finished = 10;
  end

  initial begin : run_reset_in_traffic
    int unsigned errors_before;
    wait (case_now == 11);
    errors_before = errors;
    start_case(8);
    case_reset_traffic();
    end_case("reset_in_traffic", errors_before);
    case_finished = 11;
  end

  initial begin : run_halt_against_secret
    int unsigned errors_before;
    wait (case_now == 12);
    errors_before = errors;
    start_case(8);
    case_halt_secret();
    end_case("halt_against_secret", errors_before);
    case_finished = 12;
  end

  initial begin : run_irq_clear_meets_event
    int unsigned errors_before;
    wait (case_now == 13);
    errors_before = errors;
    start_case(8);
    case_irq_meet();
    end_case("irq_clear_meets_event", errors_before);
    case_finished = 13;
  end

  initial begin : run_abort_blocked
    int unsigned errors_before;
    wait (case_now == 14);
    errors_before = errors;
    start_case(8);
    case_abort_blocked();
    end_case("abort_blocked", errors_before);
    case_finished = 14;
  end

  initial begin : run_abort_halted
    int unsigned errors_before;
    wait (case_now == 15);
    errors_before = errors;
    start_case(8);
    case_abort_halted_setup();
    end_case("abort_halted", errors_before);
    case_finished = 15;
  end

  initial begin : run_weights
    int unsigned errors_before;
    wait (case_now == 16);
    errors_before = errors;
    start_case(1500);
    case_weights();
    end_case("weights", errors_before);
    case_finished = 16;
  end

  initial begin : run_record_path_batches
    int unsigned errors_before;
    wait (case_now == 17);
    errors_before = errors;
    start_case(8);
    case_record_path_batches();
    end_case("record_path_batches", errors_before);
    case_finished = 17;
  end

  initial begin : run_record_path_abort
    int unsigned errors_before;
    wait (case_now == 18);
    errors_before = errors;
    start_case(8);
    case_record_path_abort();
    end_case("record_path_abort", errors_before);
    case_finished = 18;
  end

  initial begin : run_record_path_pairs
    int unsigned errors_before;
    wait (case_now == 19);
    errors_before = errors;
    start_case(8);
    case_record_path_pairs();
    end_case("record_path_pairs", errors_before);
    case_finished = 19;
  end

  initial begin : run_record_path_passing
    int unsigned errors_before;
    wait (case_now == 20);
    errors_before = errors;
    start_case(8);
    case_record_path_passing();
    end_case("record_path_passing", errors_before);
    case_finished = 20;
  end

  initial begin : sequencer
    $display("tb_slx_ring: W %0d, %0d cores, %0d contexts, seed %0d", W, NUM_CORES, NUM_CTX, Seed);
    for (int unsigned i = 1; i <= 20; i++) begin
      case_now = i;
      wait (case_finished == i);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_slx_ring failed");
    $finish;
  end

  initial begin
    #20ms;
    $display("tb_slx_ring: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_slx_ring timeout");
  end

endmodule
