// AXI4-Lite register driver

class tb_axil;
  virtual tce_tb_if vif;
  tb_rng            rng;
  semaphore         lock;
  int               max_skew = 2;
  int               timeout  = 2000;

  function new(virtual tce_tb_if vif, tb_rng rng);
    this.vif  = vif;
    this.rng  = rng;
    this.lock = new(1);
  endfunction

  task idle();
    vif.axil_req <= '0;
  endtask

  // Write one register, with a random skew between address and data
  task write(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data, output logic [1:0] resp);
    int aw_delay = rng.range(0, max_skew);
    int w_delay = rng.range(0, max_skew);
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    int waited = 0;
    lock.get();
    resp = AXI_RESP_SLVERR;
    while (!(aw_done && w_done)) begin
      axil_req_t req = vif.axil_req;
      req.aw_addr  = addr;
      req.aw_prot  = '0;
      req.aw_valid = !aw_done && aw_delay == 0;
      req.w_data   = data;
      req.w_strb   = 4'hF;
      req.w_valid  = !w_done && w_delay == 0;
      req.b_ready  = 1'b0;
      vif.axil_req <= req;
      @(posedge vif.clk);
      if (vif.axil_req.aw_valid && vif.axil_rsp.aw_ready) aw_done = 1'b1;
      if (vif.axil_req.w_valid && vif.axil_rsp.w_ready) w_done = 1'b1;
      if (aw_delay > 0) aw_delay--;
      if (w_delay > 0) w_delay--;
      if (++waited > timeout) begin
        tb_error($sformatf("s_axil write %h not accepted", addr));
        break;
      end
    end
    begin
      axil_req_t req = vif.axil_req;
      req.aw_valid = 1'b0;
      req.w_valid  = 1'b0;
      req.b_ready  = 1'b1;
      vif.axil_req <= req;
    end
    waited = 0;
    do begin
      @(posedge vif.clk);
      if (++waited > timeout) begin
        tb_error($sformatf("s_axil write %h got no response", addr));
        break;
      end
    end while (!vif.axil_rsp.b_valid);
    resp = vif.axil_rsp.b_resp;
    begin
      axil_req_t req = vif.axil_req;
      req.b_ready = 1'b0;
      vif.axil_req <= req;
    end
    lock.put();
  endtask

  task read(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int waited = 0;
    lock.get();
    data = '0;
    resp = AXI_RESP_SLVERR;
    begin
      axil_req_t req = vif.axil_req;
      req.ar_addr  = addr;
      req.ar_prot  = '0;
      req.ar_valid = 1'b1;
      req.r_ready  = 1'b0;
      vif.axil_req <= req;
    end
    do begin
      @(posedge vif.clk);
      if (++waited > timeout) begin
        tb_error($sformatf("s_axil read %h not accepted", addr));
        break;
      end
    end while (!vif.axil_rsp.ar_ready);
    begin
      axil_req_t req = vif.axil_req;
      req.ar_valid = 1'b0;
      req.r_ready  = 1'b1;
      vif.axil_req <= req;
    end
    waited = 0;
    do begin
      @(posedge vif.clk);
      if (++waited > timeout) begin
        tb_error($sformatf("s_axil read %h got no response", addr));
        break;
      end
    end while (!vif.axil_rsp.r_valid);
    data = vif.axil_rsp.r_data;
    resp = vif.axil_rsp.r_resp;
    begin
      axil_req_t req = vif.axil_req;
      req.r_ready = 1'b0;
      vif.axil_req <= req;
    end
    lock.put();
  endtask

  // Checked forms for ordinary use
  task wr(logic [AXIL_ADDR_W-1:0] addr, logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, resp);
    if (resp != AXI_RESP_OKAY) tb_error($sformatf("s_axil write %h resp %0d", addr, resp));
  endtask

  task rd(logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp != AXI_RESP_OKAY) tb_error($sformatf("s_axil read %h resp %0d", addr, resp));
  endtask
endclass
