// AXI4 memory model on m_axi

typedef struct {
  logic [AXI_ID_W-1:0] id;
  addr_t               addr;
  int                  beats;
  int                  sent;
  logic [1:0]          resp;
  longint unsigned     ready_cycle;
} tb_rd_burst_t;

typedef struct {
  logic [AXI_ID_W-1:0] id;
  addr_t               addr;
  int                  beats;
  int                  taken;
  logic [1:0]          resp;
} tb_wr_burst_t;

typedef struct {
  logic [AXI_ID_W-1:0] id;
  logic [1:0]          resp;
  longint unsigned     ready_cycle;
} tb_wr_resp_t;

// One written beat, as seen by the record monitor
typedef struct {
  addr_t               addr;
  logic [AXI_ID_W-1:0] id;
  logic [127:0]        data;
  logic [15:0]         strb;
  logic [1:0]          resp;
  longint unsigned     cycle;
} tb_wr_beat_t;

// Address range with injected errors or delay
typedef struct {
  addr_t      low;
  addr_t      high;
  bit         on_read;
  bit         on_write;
  logic [1:0] resp;
  int         remaining;
  int         extra_delay;
  int         id;
} tb_mem_fault_t;

class tb_axi_mem;
  virtual tce_tb_if         vif;
  tb_rng                    rng;

  logic             [127:0] line              [       addr_t];

  // Timing knobs
  int                       read_latency_min                   = 4;
  int                       read_latency_max                   = 12;
  int                       write_latency                      = 4;
  int                       ar_ready_percent                   = 80;
  int                       aw_ready_percent                   = 80;
  int                       w_ready_percent                    = 85;
  int                       r_valid_percent                    = 90;
  int                       b_valid_percent                    = 90;

  tb_mem_fault_t            faults            [            $];

  tb_rd_burst_t             reads             [            $];
  tb_wr_burst_t             writes            [            $];
  tb_wr_resp_t              responses         [            $];
  tb_wr_beat_t              pending_beats     [            $];
  tb_wr_beat_t              write_log         [            $];
  tb_wr_burst_t             aw_log            [            $];
  tb_rd_burst_t             ar_log            [            $];
  longint unsigned          ar_log_cycle      [            $];
  longint unsigned          last_read_error;
  longint unsigned          aw_cycle          [            $];

  // Statistics
  int unsigned              read_bursts;
  int unsigned              read_bursts_by_id [1 << AXI_ID_W];
  int unsigned              write_bursts;
  int unsigned              error_responses;
  int unsigned              protocol_errors;
  int unsigned              outstanding_reads;

  function new(virtual tce_tb_if vif, tb_rng rng);
    this.vif = vif;
    this.rng = rng;
  endfunction

  // Backdoor access
  function void write_line(addr_t addr, logic [127:0] data);
    line[{addr[ADDR_W-1:4], 4'h0}] = data;
  endfunction

  function logic [127:0] read_line(addr_t addr);
    addr_t key = {addr[ADDR_W-1:4], 4'h0};
    if (line.exists(key)) return line[key];
    return '0;
  endfunction

  function void write_word(addr_t addr, logic [31:0] data);
    logic [127:0] value = read_line(addr);
    value[addr[3:2]*32+:32] = data;
    write_line(addr, value);
  endfunction

  // A fault with an id of -1 matches bursts of every AXI ID
  function void add_fault(addr_t low, addr_t high, bit on_read, bit on_write, logic [1:0] resp,
                          int count, int extra_delay = 0, int id = -1);
    tb_mem_fault_t fault;
    fault.low         = low;
    fault.high        = high;
    fault.on_read     = on_read;
    fault.on_write    = on_write;
    fault.resp        = resp;
    fault.remaining   = count;
    fault.extra_delay = extra_delay;
    fault.id          = id;
    faults.push_back(fault);
  endfunction

  function void clear_faults();
    faults.delete();
  endfunction

  // Find the response and delay that the fault list gives a burst
  function void match_fault(addr_t addr, logic [AXI_ID_W-1:0] id, bit is_read,
                            output logic [1:0] resp, output int delay);
    resp  = AXI_RESP_OKAY;
    delay = 0;
    foreach (faults[i]) begin
      if (addr < faults[i].low || addr > faults[i].high) continue;
      if (faults[i].id >= 0 && int'(id) != faults[i].id) continue;
      if (is_read ? !faults[i].on_read : !faults[i].on_write) continue;
      if (faults[i].remaining == 0) continue;
      if (faults[i].remaining > 0) faults[i].remaining--;
      delay += faults[i].extra_delay;
      if (faults[i].resp != AXI_RESP_OKAY) resp = faults[i].resp;
    end
  endfunction

  function void protocol_error(string message);
    protocol_errors++;
    tb_error($sformatf("m_axi: %s", message));
  endfunction

  function void check_burst(axi_ax_t ax, string channel);
    addr_t last_byte = ax.addr + addr_t'((int'(ax.len) + 1) * 16 - 1);
    if (ax.size != 3'd4) protocol_error($sformatf("%s size %0d", channel, ax.size));
    if (ax.burst != 2'b01) protocol_error($sformatf("%s burst type %0d", channel, ax.burst));
    if (ax.addr[3:0] != 0) protocol_error($sformatf("%s unaligned address %h", channel, ax.addr));
    if (ax.addr[ADDR_W-1:12] != last_byte[ADDR_W-1:12]) begin
      protocol_error($sformatf(
                     "%s burst at %h of %0d beats crosses 4 KB", channel, ax.addr, ax.len + 1));
    end
  endfunction

  // Drop bus state when the peers are reset
  function void reset_bus();
    reads.delete();
    writes.delete();
    responses.delete();
    pending_beats.delete();
    outstanding_reads = 0;
  endfunction

  task run();
    axi_rsp_t rsp;
    axi_req_t req;
    forever begin
      @(posedge vif.clk);
      req = vif.axi_req;
      rsp = vif.axi_rsp;
      if (!vif.rst_n) begin
        reset_bus();
        vif.axi_rsp <= '0;
        continue;
      end
      sample (req, rsp);
      drive(rsp);
    end
  endtask

  function void sample (axi_req_t req, axi_rsp_t rsp);
    // Take read addresses
    if (req.ar_valid && rsp.ar_ready) begin
      tb_rd_burst_t burst;
      int delay;
      check_burst(req.ar, "AR");
      burst.id    = req.ar.id;
      burst.addr  = req.ar.addr;
      burst.beats = int'(req.ar.len) + 1;
      burst.sent  = 0;
      match_fault(req.ar.addr, req.ar.id, 1'b1, burst.resp, delay);
      read_bursts_by_id[req.ar.id]++;
      burst.ready_cycle = vif.cycle +
          longint'(rng.range(read_latency_min, read_latency_max) + delay);
      reads.push_back(burst);
      ar_log.push_back(burst);
      ar_log_cycle.push_back(vif.cycle);
      read_bursts++;
      outstanding_reads++;
    end

    // Retire read beats
    if (rsp.r_valid && req.r_ready) begin
      if (rsp.r.resp != AXI_RESP_OKAY) last_read_error = vif.cycle;
      reads[0].sent++;
      if (reads[0].sent == reads[0].beats) begin
        void'(reads.pop_front());
        outstanding_reads--;
      end
    end

    // Take write addresses
    if (req.aw_valid && rsp.aw_ready) begin
      tb_wr_burst_t burst;
      int delay;
      check_burst(req.aw, "AW");
      burst.id    = req.aw.id;
      burst.addr  = req.aw.addr;
      burst.beats = int'(req.aw.len) + 1;
      burst.taken = 0;
      match_fault(req.aw.addr, req.aw.id, 1'b0, burst.resp, delay);
      writes.push_back(burst);
      aw_log.push_back(burst);
      aw_cycle.push_back(vif.cycle);
      write_bursts++;
    end

    // Take write data
    if (req.w_valid && rsp.w_ready) begin
      tb_wr_beat_t beat;
      beat.data  = req.w.data;
      beat.strb  = req.w.strb;
      beat.cycle = vif.cycle;
      pending_beats.push_back(beat);
      if (writes.size() > 0) begin
        int beat_index = writes[0].taken + pending_beats.size() - 1;
        bit expect_last = (beat_index == writes[0].beats - 1);
        if (req.w.last != expect_last) begin
          protocol_error($sformatf(
                         "WLAST %0d on beat %0d of %0d", req.w.last, beat_index + 1, writes[0].beats
                         ));
        end
      end
    end
    commit_writes();

    // Retire write responses
    if (rsp.b_valid && req.b_ready) void'(responses.pop_front());
  endfunction

  // Apply data beats to the bursts whose addresses have arrived
  function void commit_writes();
    while (writes.size() > 0 && pending_beats.size() > 0) begin
      tb_wr_beat_t beat = pending_beats.pop_front();
      addr_t addr = writes[0].addr + addr_t'(writes[0].taken * 16);
      logic [127:0] value = read_line(addr);
      beat.addr = addr;
      beat.id   = writes[0].id;
      beat.resp = writes[0].resp;
      if (writes[0].resp == AXI_RESP_OKAY) begin
        for (int lane = 0; lane < 16; lane++) begin
          if (beat.strb[lane]) value[lane*8+:8] = beat.data[lane*8+:8];
        end
        write_line(addr, value);
      end
      write_log.push_back(beat);
      writes[0].taken++;
      if (writes[0].taken == writes[0].beats) begin
        tb_wr_resp_t response;
        response.id          = writes[0].id;
        response.resp        = writes[0].resp;
        response.ready_cycle = vif.cycle + longint'(write_latency);
        responses.push_back(response);
        if (writes[0].resp != AXI_RESP_OKAY) error_responses++;
        void'(writes.pop_front());
      end
    end
  endfunction

  function void drive(axi_rsp_t previous);
    axi_rsp_t next = previous;

    next.ar_ready = rng.chance(ar_ready_percent);
    next.aw_ready = rng.chance(aw_ready_percent);
    next.w_ready  = rng.chance(w_ready_percent);

    // Hold an unaccepted R beat, else offer the next one
    if (!(previous.r_valid && !vif.axi_req.r_ready)) begin
      next.r_valid = 1'b0;
      if (reads.size() > 0 && reads[0].ready_cycle <= vif.cycle && rng.chance(
              r_valid_percent
          )) begin
        addr_t addr = reads[0].addr + addr_t'(reads[0].sent * 16);
        next.r_valid = 1'b1;
        next.r.id    = reads[0].id;
        next.r.resp  = reads[0].resp;
        next.r.data  = (reads[0].resp == AXI_RESP_OKAY) ? read_line(addr) : {4{32'hDEAD_BEEF}};
        next.r.last  = (reads[0].sent == reads[0].beats - 1);
        if (reads[0].resp != AXI_RESP_OKAY && reads[0].sent == 0) error_responses++;
      end
    end

    // Hold an unaccepted B response, else offer the next one
    if (!(previous.b_valid && !vif.axi_req.b_ready)) begin
      next.b_valid = 1'b0;
      if (responses.size() > 0 && responses[0].ready_cycle <= vif.cycle && rng.chance(
              b_valid_percent
          )) begin
        next.b_valid = 1'b1;
        next.b.id    = responses[0].id;
        next.b.resp  = responses[0].resp;
      end
    end

    vif.axi_rsp <= next;
  endfunction
endclass
