// AXI4-Lite register driver

class slx_tb_lite;

  virtual slx_tb_axil_if vif;
  slx_tb_rng rng;
  semaphore write_lock;
  semaphore read_lock;
  int unsigned max_delay = 2;  // random cycles before each valid and ready
  int unsigned timeout = 2000;
  longint unsigned write_cycle;  // edge at which the last write had both AW and W
  longint unsigned read_cycle;  // edge at which the last read had AR

  function new(virtual slx_tb_axil_if vif, int unsigned seed);
    this.vif = vif;
    rng = new(seed);
    write_lock = new(1);
    read_lock = new(1);
  endfunction

  function void drive_idle();
    vif.awvalid = 1'b0;
    vif.awaddr  = '0;
    vif.wvalid  = 1'b0;
    vif.wdata   = '0;
    vif.wstrb   = '0;
    vif.bready  = 1'b0;
    vif.arvalid = 1'b0;
    vif.araddr  = '0;
    vif.rready  = 1'b0;
  endfunction

  // A response of 2'bxx... is never returned; RESP_RESET marks an access cut by reset.
  task write(bit [11:0] addr, bit [31:0] data, output int resp, input bit [3:0] strb = 4'hF);
    int unsigned aw_delay = rng.below(max_delay + 1);
    int unsigned w_delay = rng.below(max_delay + 1);
    int unsigned b_delay = rng.below(max_delay + 1);
    int unsigned count = 0;
    bit aw_done = 0;
    bit w_done = 0;
    write_lock.get();
    @(negedge vif.clk);
    resp = RESP_RESET;
    forever begin
      if (!aw_done && count >= aw_delay) begin
        vif.awvalid = 1'b1;
        vif.awaddr  = addr;
      end
      if (!w_done && count >= w_delay) begin
        vif.wvalid = 1'b1;
        vif.wdata  = data;
        vif.wstrb  = strb;
      end
      @(negedge vif.clk);
      count++;
      if (!vif.rst_n) break;
      if (vif.awvalid && vif.aw_fire_q) begin
        aw_done = 1;
        vif.awvalid = 1'b0;
      end
      if (vif.wvalid && vif.w_fire_q) begin
        w_done = 1;
        vif.wvalid = 1'b0;
      end
      if (aw_done && w_done) begin
        write_cycle = slx_tb_cycle;
        count = 0;
        forever begin
          if (count >= b_delay) vif.bready = 1'b1;
          @(negedge vif.clk);
          count++;
          if (!vif.rst_n) break;
          if (vif.bready && vif.b_fire_q) begin
            resp = vif.bresp_q;
            break;
          end
          if (count > timeout) begin
            slx_tb_error($sformatf("register write %h: no B response", addr));
            break;
          end
        end
        break;
      end
      if (count > timeout) begin
        slx_tb_error($sformatf("register write %h: AW or W not accepted", addr));
        break;
      end
    end
    vif.awvalid = 1'b0;
    vif.wvalid  = 1'b0;
    vif.bready  = 1'b0;
    write_lock.put();
  endtask

  task read(bit [11:0] addr, output bit [31:0] data, output int resp);
    int unsigned ar_delay = rng.below(max_delay + 1);
    int unsigned r_delay = rng.below(max_delay + 1);
    int unsigned count = 0;
    read_lock.get();
    @(negedge vif.clk);
    resp = RESP_RESET;
    data = '0;
    forever begin
      if (count >= ar_delay) begin
        vif.arvalid = 1'b1;
        vif.araddr  = addr;
      end
      @(negedge vif.clk);
      count++;
      if (!vif.rst_n) break;
      if (vif.arvalid && vif.ar_fire_q) begin
        vif.arvalid = 1'b0;
        read_cycle = slx_tb_cycle;
        count = 0;
        forever begin
          if (count >= r_delay) vif.rready = 1'b1;
          @(negedge vif.clk);
          count++;
          if (!vif.rst_n) break;
          if (vif.rready && vif.r_fire_q) begin
            resp = vif.rresp_q;
            data = vif.rdata_q;
            break;
          end
          if (count > timeout) begin
            slx_tb_error($sformatf("register read %h: no R response", addr));
            break;
          end
        end
        break;
      end
      if (count > timeout) begin
        slx_tb_error($sformatf("register read %h: AR not accepted", addr));
        break;
      end
    end
    vif.arvalid = 1'b0;
    vif.rready  = 1'b0;
    read_lock.put();
  endtask

  // CHECKED ACCESSES
  task write_ok(bit [11:0] addr, bit [31:0] data);
    int resp;
    write(addr, data, resp);
    if (resp != RESP_OKAY && resp != RESP_RESET)
      slx_tb_error($sformatf("register write %h = %h answered %0d", addr, data, resp));
  endtask

  task write_refused(bit [11:0] addr, bit [31:0] data, input bit [3:0] strb = 4'hF);
    int resp;
    write(addr, data, resp, strb);
    if (resp != RESP_SLVERR)
      slx_tb_error($sformatf("register write %h = %h answered %0d, not SLVERR", addr, data, resp));
  endtask

  task read_ok(bit [11:0] addr, output bit [31:0] data);
    int resp;
    read(addr, data, resp);
    if (resp != RESP_OKAY && resp != RESP_RESET) slx_tb_error($sformatf("register read %h answered %0d", addr, resp));
  endtask

  task expect_read(bit [11:0] addr, bit [31:0] value, bit [31:0] mask = '1);
    bit [31:0] data;
    read_ok(addr, data);
    if ((data & mask) != (value & mask))
      slx_tb_error($sformatf("register %h reads %h, expected %h (mask %h)", addr, data, value, mask));
  endtask

endclass
