// DMA unit testbench
module tb_dma;
  import tce_pkg::*;

  // Helpers take whole requests and bursts and read only some fields.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int unsigned NUM_RD = DMA_NUM_RD;
  localparam int unsigned NUM_WR = DMA_NUM_WR;
  localparam int unsigned TIMEOUT_CYCLES = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  axi_req_t m_axi_req;
  axi_rsp_t m_axi_rsp;
  tce_ctrl_t ctrl;

  logic [NUM_RD-1:0] rd_req_valid;
  logic [NUM_RD-1:0] rd_req_ready;
  dma_req_t [NUM_RD-1:0] rd_req;
  logic [NUM_RD-1:0] rd_rsp_valid;
  logic [NUM_RD-1:0] rd_rsp_ready;
  dma_rd_rsp_t [NUM_RD-1:0] rd_rsp;
  logic [NUM_WR-1:0] wr_req_valid;
  logic [NUM_WR-1:0] wr_req_ready;
  dma_req_t [NUM_WR-1:0] wr_req;
  logic [NUM_WR-1:0] wr_data_valid;
  logic [NUM_WR-1:0] wr_data_ready;
  dma_wr_data_t [NUM_WR-1:0] wr_data;
  logic [NUM_WR-1:0] wr_rsp_valid;
  logic [NUM_WR-1:0] wr_rsp_ready;
  dma_wr_rsp_t [NUM_WR-1:0] wr_rsp;
  logic quiesce;
  logic idle;
  logic [NUM_CTX-1:0] busy;
  logic error_event;

  tce_dma u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_req    (m_axi_req),
      .m_axi_rsp    (m_axi_rsp),
      .ctrl         (ctrl),
      .rd_req_valid (rd_req_valid),
      .rd_req_ready (rd_req_ready),
      .rd_req       (rd_req),
      .rd_rsp_valid (rd_rsp_valid),
      .rd_rsp_ready (rd_rsp_ready),
      .rd_rsp       (rd_rsp),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req       (wr_req),
      .wr_data_valid(wr_data_valid),
      .wr_data_ready(wr_data_ready),
      .wr_data      (wr_data),
      .wr_rsp_valid (wr_rsp_valid),
      .wr_rsp_ready (wr_rsp_ready),
      .wr_rsp       (wr_rsp),
      .quiesce      (quiesce),
      .idle         (idle),
      .busy         (busy),
      .error_event  (error_event)
  );

  always #5 clk = !clk;

  // --------------------------------------------------------------------------
  // Random numbers and run options
  // --------------------------------------------------------------------------
  int unsigned rng_state;
  int unsigned seed;
  int unsigned requests_per_client;
  int unsigned retry_limit;
  int unsigned error_percent;
  bit          use_quiesce;
  bit          use_reset;
  int unsigned errors;
  int unsigned cycle;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 17);
    rng_state = rng_state ^ (rng_state << 5);
    return rng_state;
  endfunction

  function automatic int unsigned rnd_range(int unsigned low, int unsigned high);
    return low + (rnd() % (high - low + 1));
  endfunction

  function automatic int unsigned mix(longint unsigned value);
    longint unsigned h;
    h = value * 64'h9E37_79B9_7F4A_7C15;
    h = h ^ (h >> 29);
    h = h * 64'hBF58_476D_1CE4_E5B9;
    h = h ^ (h >> 32);
    return h[31:0];
  endfunction

  // Read memory content is a fixed function of the beat address
  function automatic logic [127:0] read_pattern(addr_t address);
    return {
      mix({24'd1, address}), mix({24'd2, address}), mix({24'd3, address}), mix({24'd4, address})
    };
  endfunction

  // Consecutive failures planned for the burst that starts at an address
  function automatic int unsigned planned_failures(addr_t address, bit is_write);
    int unsigned h;
    h = mix({23'd77, is_write, address}) % 100;
    if (h >= error_percent) return 0;
    h = mix({23'd78, is_write, address}) % 8;
    if (h < 4) return 1;
    if (h < 6) return 2;
    return 15;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors < 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endtask

  // --------------------------------------------------------------------------
  // Expected results
  // --------------------------------------------------------------------------
  typedef struct {
    logic [127:0]         data;
    logic [DMA_TAG_W-1:0] tag;
    bit                   last;
    bit                   error;
  } read_beat_t;

  typedef struct {
    addr_t                addr;
    int unsigned          beats;
    logic [DMA_TAG_W-1:0] tag;
    bit                   error;
  } write_job_t;

  read_beat_t              read_expect          [NUM_RD][$];
  write_job_t              write_expect         [NUM_WR][$];
  logic            [127:0] write_data           [NUM_WR][$];
  int unsigned             expected_fail_events;
  int unsigned             seen_fail_events;
  bit                      loose_errors;
  longint unsigned         read_beats_done;
  int unsigned             writes_done;

  // Split rule of the specification
  function automatic int unsigned burst_length(addr_t address, int unsigned remaining);
    int unsigned to_page;
    to_page = 256 - int'(address[11:4]);
    if (to_page > 16) to_page = 16;
    return (remaining < to_page) ? remaining : to_page;
  endfunction

  function automatic bit burst_fails(addr_t address, bit is_write);
    return planned_failures(address, is_write) > retry_limit;
  endfunction

  task automatic expect_read(int c, dma_req_t request);
    addr_t address;
    int unsigned left;
    int unsigned index;
    address = request.addr;
    left = 32'(request.beats);
    index = 0;
    while (left > 0) begin
      int unsigned length;
      bit failed;
      length = burst_length(address, left);
      failed = burst_fails(address, 1'b0);
      if (failed) expected_fail_events++;
      for (int b = 0; b < length; b++) begin
        read_beat_t beat;
        beat.data  = failed ? '0 : read_pattern(address + addr_t'(16 * b));
        beat.tag   = request.tag;
        beat.last  = (index + 1 == 32'(request.beats));
        beat.error = failed;
        read_expect[c].push_back(beat);
        index++;
      end
      address = address + addr_t'(16 * length);
      left -= length;
    end
  endtask

  function automatic bit write_fails(dma_req_t request);
    addr_t address;
    int unsigned left;
    bit any;
    address = request.addr;
    left = 32'(request.beats);
    any = 1'b0;
    while (left > 0) begin
      int unsigned length;
      length = burst_length(address, left);
      if (burst_fails(address, 1'b1)) begin
        any = 1'b1;
        expected_fail_events++;
      end
      address = address + addr_t'(16 * length);
      left -= length;
    end
    return any;
  endfunction

  // --------------------------------------------------------------------------
  // Slave model
  // --------------------------------------------------------------------------
  typedef struct {
    axi_ax_t     ax;
    int unsigned ready_cycle;
    int unsigned error_beat;
    logic [1:0]  error_resp;
  } bus_burst_t;

  logic        [127:0] memory     [addr_t];
  int unsigned         attempts   [bit      [40:0]];
  bus_burst_t          read_queue [     $];
  bus_burst_t          write_queue[     $];
  bus_burst_t          b_queue    [     $];
  typedef logic [127:0] beat_list_t[$];
  beat_list_t          w_bursts         [$];
  logic        [127:0] w_collect        [$];
  bit                  r_active;
  bus_burst_t          r_burst;
  int unsigned         r_beat;
  int unsigned         bus_error_bursts;
  int unsigned         r_ready_percent;
  int unsigned         ready_percent;

  // Decide whether this attempt at a burst fails
  function automatic bit attempt_fails(addr_t address, bit is_write);
    bit [40:0] key;
    int unsigned planned;
    bit failed;
    key = {is_write, address};
    planned = planned_failures(address, is_write);
    if (!attempts.exists(key)) attempts[key] = 0;
    failed = attempts[key] < planned;
    if (failed && attempts[key] + 1 < retry_limit + 1) begin
      attempts[key] = attempts[key] + 1;
    end else begin
      attempts[key] = 0;
    end
    return failed;
  endfunction

  task automatic check_burst(axi_ax_t ax, string channel);
    if (ax.len > 8'd15) fail($sformatf("%s burst longer than 16 beats", channel));
    if (32'(ax.addr[11:0]) + 16 * (32'(ax.len) + 1) > 4096)
      fail($sformatf("%s burst crosses 4 KB at %h", channel, ax.addr));
    if (ax.size != 3'd4 || ax.burst != 2'b01) fail($sformatf("%s size or burst type", channel));
    if (ax.addr[3:0] != 4'h0) fail($sformatf("%s address not aligned", channel));
  endtask

  task automatic reset_slave();
    read_queue.delete();
    write_queue.delete();
    b_queue.delete();
    w_bursts.delete();
    w_collect.delete();
    r_active = 1'b0;
    r_beat   = 0;
    attempts.delete();
  endtask

  // --------------------------------------------------------------------------
  // Client drivers
  // --------------------------------------------------------------------------
  addr_t               read_next         [NUM_RD];
  addr_t               write_next        [NUM_WR];
  int unsigned         read_issued       [NUM_RD];
  int unsigned         write_issued      [NUM_WR];
  int unsigned         write_data_left   [NUM_WR];
  logic        [127:0] write_send        [NUM_WR] [$];
  int unsigned         rsp_ready_percent;
  int unsigned         tag_counter;

  function automatic dma_req_t make_request(inout addr_t next);
    dma_req_t request;
    int unsigned beats;
    int unsigned step;
    case (rnd() % 8)
      0: beats = rnd_range(17, 200);
      1: beats = 34;
      2: beats = 1;
      default: beats = rnd_range(1, 40);
    endcase
    if (rnd() % 4 == 0) begin
      // Start just below a 4 KB boundary
      next = {next[ADDR_W-1:12] + 28'd2, 12'h000} - addr_t'(16 * rnd_range(1, 20));
    end
    request.addr  = next;
    request.beats = DMA_LEN_W'(beats);
    request.tag   = DMA_TAG_W'(tag_counter);
    tag_counter++;
    step = 16 * (beats + rnd_range(0, 3));
    next = next + addr_t'(step);
    return request;
  endfunction

  task automatic reset_clients();
    for (int c = 0; c < NUM_RD; c++) begin
      read_expect[c].delete();
    end
    for (int c = 0; c < NUM_WR; c++) begin
      write_expect[c].delete();
      write_send[c].delete();
      write_data[c].delete();
      write_data_left[c] = 0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Cycle process
  // --------------------------------------------------------------------------
  bit traffic_on;
  bit quiesce_idle_seen;

  bit request_after_reset;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_clients();
      reset_slave();
      m_axi_rsp     <= '0;
      rd_req_valid  <= '0;
      wr_req_valid  <= '0;
      wr_data_valid <= '0;
      rd_rsp_ready  <= '0;
      wr_rsp_ready  <= '0;
      if (request_after_reset) begin
        rd_req_valid[0] <= 1'b1;
        rd_req[0] <= make_request(read_next[0]);
        request_after_reset = 1'b0;
      end
    end else begin
      // Observe client handshakes
      for (int c = 0; c < NUM_RD; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          expect_read(c, rd_req[c]);
          read_issued[c]++;
          rd_req_valid[c] <= 1'b0;
        end
        if (rd_rsp_valid[c] && rd_rsp_ready[c]) begin
          if (read_expect[c].size() == 0) begin
            fail($sformatf("read client %0d: unexpected beat", c));
          end else begin
            read_beat_t want;
            want = read_expect[c].pop_front();
            if (rd_rsp[c].tag != want.tag || rd_rsp[c].last != want.last)
              fail($sformatf(
                   "read client %0d: tag %h last %b, expected %h %b",
                   c,
                   rd_rsp[c].tag,
                   rd_rsp[c].last,
                   want.tag,
                   want.last
                   ));
            if (rd_rsp[c].error && rd_rsp[c].data != '0)
              fail($sformatf("read client %0d: failed beat carries data", c));
            if (!rd_rsp[c].error && !(loose_errors && want.error) && rd_rsp[c].data != want.data)
              fail($sformatf("read client %0d: data mismatch tag %h", c, want.tag));
            if (!loose_errors && rd_rsp[c].error != want.error)
              fail($sformatf(
                   "read client %0d: error %b, expected %b", c, rd_rsp[c].error, want.error));
            if (loose_errors && want.error && !rd_rsp[c].error)
              fail($sformatf("read client %0d: failed burst passed as good", c));
            read_beats_done++;
          end
        end
      end

      for (int c = 0; c < NUM_WR; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          write_job_t job;
          job.addr  = wr_req[c].addr;
          job.beats = 32'(wr_req[c].beats);
          job.tag   = wr_req[c].tag;
          job.error = write_fails(wr_req[c]);
          write_expect[c].push_back(job);
          for (int b = 0; b < job.beats; b++) begin
            logic [127:0] value;
            value = {rnd(), rnd(), rnd(), rnd()};
            write_send[c].push_back(value);
            write_data[c].push_back(value);
          end
          write_issued[c]++;
          wr_req_valid[c] <= 1'b0;
        end
        if (wr_data_valid[c] && wr_data_ready[c]) begin
          void'(write_send[c].pop_front());
          write_data_left[c]--;
          wr_data_valid[c] <= 1'b0;
        end
        if (wr_rsp_valid[c] && wr_rsp_ready[c]) begin
          if (write_expect[c].size() == 0) begin
            fail($sformatf("write client %0d: unexpected response", c));
          end else begin
            write_job_t job;
            job = write_expect[c].pop_front();
            if (wr_rsp[c].tag != job.tag) fail($sformatf("write client %0d: tag", c));
            if (!loose_errors && wr_rsp[c].error != job.error)
              fail($sformatf(
                   "write client %0d: error %b expected %b tag %h",
                   c,
                   wr_rsp[c].error,
                   job.error,
                   job.tag
                   ));
            if (loose_errors && job.error && !wr_rsp[c].error)
              fail($sformatf("write client %0d: failed write reported good", c));
            for (int b = 0; b < job.beats; b++) begin
              logic [127:0] value;
              addr_t address;
              value   = write_data[c].pop_front();
              address = job.addr + addr_t'(16 * b);
              if (!wr_rsp[c].error) begin
                if (!memory.exists(address) || memory[address] != value)
                  fail($sformatf("write client %0d: memory at %h", c, address));
              end
            end
            writes_done++;
          end
        end
      end

      // Drive new requests and data
      for (int c = 0; c < NUM_RD; c++) begin
        if (traffic_on && !(rd_req_valid[c] && !rd_req_ready[c]) &&
            read_issued[c] < requests_per_client && rnd() % 3 == 0) begin
          rd_req_valid[c] <= 1'b1;
          rd_req[c] <= make_request(read_next[c]);
        end
        rd_rsp_ready[c] <= (rnd() % 100) < rsp_ready_percent;
      end
      for (int c = 0; c < NUM_WR; c++) begin
        if (traffic_on && !(wr_req_valid[c] && !wr_req_ready[c]) &&
            write_issued[c] < requests_per_client && write_data_left[c] == 0 &&
            rnd() % 3 == 0) begin
          dma_req_t request;
          request = make_request(write_next[c]);
          wr_req_valid[c] <= 1'b1;
          wr_req[c] <= request;
          write_data_left[c] = 32'(request.beats);
        end
        if (!(wr_data_valid[c] && !wr_data_ready[c])) begin
          if (write_send[c].size() > 0 && rnd() % 4 != 0) begin
            wr_data_valid[c] <= 1'b1;
            wr_data[c].data  <= write_send[c][0];
            wr_data[c].last  <= (write_data_left[c] == 1);
          end
        end
        wr_rsp_ready[c] <= (rnd() % 100) < rsp_ready_percent;
      end

      // Slave: address channels
      if (m_axi_req.ar_valid && m_axi_rsp.ar_ready) begin
        bus_burst_t burst;
        check_burst(m_axi_req.ar, "AR");
        burst.ax = m_axi_req.ar;
        burst.ready_cycle = cycle + rnd_range(2, 40);
        burst.error_beat = 99;
        if (attempt_fails(m_axi_req.ar.addr, 1'b0)) begin
          burst.error_beat = rnd() % (32'(m_axi_req.ar.len) + 1);
          burst.error_resp = (rnd() % 2 == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
          bus_error_bursts++;
        end
        read_queue.push_back(burst);
      end
      if (m_axi_req.aw_valid && m_axi_rsp.aw_ready) begin
        bus_burst_t burst;
        check_burst(m_axi_req.aw, "AW");
        burst.ax = m_axi_req.aw;
        burst.error_beat = 99;
        burst.ready_cycle = 0;
        write_queue.push_back(burst);
      end

      // Slave: write data, which may run ahead of its AW
      if (m_axi_req.w_valid && m_axi_rsp.w_ready) begin
        if (m_axi_req.w.strb != '1) fail("WSTRB not all ones");
        w_collect.push_back(m_axi_req.w.data);
        if (m_axi_req.w.last) begin
          w_bursts.push_back(w_collect);
          w_collect.delete();
        end
      end
      if (w_bursts.size() > 0 && write_queue.size() > 0) begin
        bus_burst_t burst;
        beat_list_t beats;
        burst = write_queue.pop_front();
        beats = w_bursts.pop_front();
        if (beats.size() != 32'(burst.ax.len) + 1) fail("WLAST misplaced");
        for (int b = 0; b < beats.size(); b++) begin
          memory[burst.ax.addr+addr_t'(16*b)] = beats[b];
        end
        burst.ready_cycle = cycle + rnd_range(1, 60);
        burst.error_resp  = AXI_RESP_OKAY;
        if (attempt_fails(burst.ax.addr, 1'b1)) begin
          burst.error_resp = (rnd() % 2 == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
          bus_error_bursts++;
        end
        b_queue.push_back(burst);
      end

      // Slave: read data, one burst at a time, oldest ready burst of any ID
      if (m_axi_rsp.r_valid && m_axi_req.r_ready) begin
        if (m_axi_rsp.r.last) begin
          r_active = 1'b0;
          r_beat   = 0;
        end else begin
          r_beat++;
        end
      end
      if (!r_active) begin
        for (int i = 0; i < read_queue.size(); i++) begin
          bit older_same_id;
          older_same_id = 1'b0;
          for (int j = 0; j < i; j++) begin
            if (read_queue[j].ax.id == read_queue[i].ax.id) older_same_id = 1'b1;
          end
          if (!older_same_id && read_queue[i].ready_cycle <= cycle && rnd() % 2 == 0) begin
            r_burst = read_queue[i];
            read_queue.delete(i);
            r_active = 1'b1;
            r_beat   = 0;
            break;
          end
        end
      end
      if (r_active && (rnd() % 100) < r_ready_percent) begin
        m_axi_rsp.r_valid <= 1'b1;
        m_axi_rsp.r.id <= r_burst.ax.id;
        m_axi_rsp.r.data <= read_pattern(r_burst.ax.addr + addr_t'(16 * r_beat));
        m_axi_rsp.r.resp <= (r_beat == r_burst.error_beat) ? r_burst.error_resp : AXI_RESP_OKAY;
        m_axi_rsp.r.last <= (r_beat == 32'(r_burst.ax.len));
      end else begin
        m_axi_rsp.r_valid <= 1'b0;
      end

      // Slave: write responses in order
      if (m_axi_rsp.b_valid && m_axi_req.b_ready) begin
        void'(b_queue.pop_front());
      end
      if (b_queue.size() > 0 && b_queue[0].ready_cycle <= cycle &&
          !(m_axi_rsp.b_valid && !m_axi_req.b_ready)) begin
        m_axi_rsp.b_valid <= 1'b1;
        m_axi_rsp.b.id <= b_queue[0].ax.id;
        m_axi_rsp.b.resp <= b_queue[0].error_resp;
      end else begin
        m_axi_rsp.b_valid <= 1'b0;
      end

      // Slave: random ready
      m_axi_rsp.ar_ready <= (rnd() % 100) < ready_percent;
      m_axi_rsp.aw_ready <= (rnd() % 100) < ready_percent;
      m_axi_rsp.w_ready  <= (rnd() % 100) < ready_percent;

      if (error_event) seen_fail_events++;
      if (busy != '0) fail("busy is not tied low");

      // Quiesce must hold the bus quiet once idle
      if (quiesce && idle) quiesce_idle_seen = 1'b1;
      if (quiesce && quiesce_idle_seen && (m_axi_req.ar_valid || m_axi_req.aw_valid))
        fail("address issued while quiesced and idle");
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  function automatic bit all_done();
    for (int c = 0; c < NUM_RD; c++) begin
      if (read_issued[c] < requests_per_client || read_expect[c].size() != 0 || rd_req_valid[c])
        return 1'b0;
    end
    for (int c = 0; c < NUM_WR; c++) begin
      if (write_issued[c] < requests_per_client || write_expect[c].size() != 0 || wr_req_valid[c])
        return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic apply_reset(int unsigned length);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    request_after_reset = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic run_quiesce();
    int unsigned wait_cycles;
    quiesce <= 1'b1;
    quiesce_idle_seen = 1'b0;
    wait_cycles = 0;
    while (!(idle && quiesce)) begin
      @(posedge clk);
      wait_cycles++;
      if (wait_cycles > 5000) begin
        fail("idle not reached under quiesce");
        break;
      end
    end
    $display("  quiesce reached idle after %0d cycles", wait_cycles);
    repeat (rnd_range(20, 200)) @(posedge clk);
    quiesce <= 1'b0;
    quiesce_idle_seen = 1'b0;
  endtask

  initial begin
    string name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("requests=%d", requests_per_client)) requests_per_client = 150;
    if (!$value$plusargs("retry_limit=%d", retry_limit)) retry_limit = 2;
    if (!$value$plusargs("error_percent=%d", error_percent)) error_percent = 10;
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("rsp_ready_percent=%d", rsp_ready_percent)) rsp_ready_percent = 70;
    name = "dma";
    void'($value$plusargs("name=%s", name));
    use_quiesce = $test$plusargs("quiesce");
    use_reset = $test$plusargs("reset");
    r_ready_percent = 80;
    rng_state = seed * 32'h9E37_79B9 + 32'd7;
    loose_errors = use_quiesce || use_reset;

    ctrl = '0;
    ctrl.retry_limit = 4'(retry_limit);
    quiesce = 1'b0;
    traffic_on = 1'b0;
    for (int c = 0; c < NUM_RD; c++) begin
      int unsigned region;
      region = c + 1;
      read_next[c] = addr_t'(region) << 28;
    end
    for (int c = 0; c < NUM_WR; c++) begin
      int unsigned region;
      region = c + 8;
      write_next[c] = addr_t'(region) << 28;
    end
    request_after_reset = 1'b0;
    $display("Starting %s: seed %0d, %0d requests a client, retry limit %0d, %0d%% failing bursts",
             name, seed, requests_per_client, retry_limit, error_percent);

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Reset in mid-traffic, then a request in the first cycle after reset
    if (use_reset) begin
      traffic_on = 1'b1;
      for (int round = 0; round < 3; round++) begin
        repeat (rnd_range(300, 1500)) @(posedge clk);
        $display("  reset in mid-traffic at cycle %0d", cycle);
        traffic_on = 1'b0;
        apply_reset(rnd_range(2, 6));
        traffic_on = 1'b1;
      end
    end

    traffic_on = 1'b1;
    while (!all_done()) begin
      @(posedge clk);
      if (use_quiesce && rnd() % 1500 == 0) begin
        $display("  quiesce at cycle %0d", cycle);
        run_quiesce();
      end
      if (cycle > TIMEOUT_CYCLES) begin
        fail("time-out waiting for client responses");
        break;
      end
      if (cycle % 20000 == 0)
        $display(
            "  cycle %0d: %0d read beats, %0d writes done", cycle, read_beats_done, writes_done
        );
    end
    repeat (200) @(posedge clk);
    if (!idle) fail("not idle at the end");

    if (!loose_errors && seen_fail_events != expected_fail_events)
      fail($sformatf("error_event %0d pulses, expected %0d", seen_fail_events, expected_fail_events
           ));
    $display("  %0d read beats, %0d writes, %0d bus errors injected, %0d error events",
             read_beats_done, writes_done, bus_error_bursts, seen_fail_events);
    if (errors == 0) $display("PASS %s", name);
    else $display("FAIL %s (%0d errors)", name, errors);
    $finish;
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
