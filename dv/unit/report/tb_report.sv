// Sounding report testbench
`timescale 1ns / 1ps

module tb_report;
  import tce_pkg::*;
  import tce_stats_pkg::*;

  localparam tce_cfg_t CFG = TCE_CFG;
  localparam longint WATCHDOG_CYCLES = 2000000;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ctx_cfg_t         [NUM_CTX-1:0]                ctx_cfg;
  logic             [NUM_CTX-1:0]                ctx_flush;
  logic             [NUM_CTX-1:0][MAX_USERS-1:0] user_abort;
  logic                                          report_enable;
  port_timing_tab_t                              port_timing;
  est_choice_tab_t                               est_choice;
  logic                                          quality_valid;
  port_quality_t                                 quality;
  logic                                          doppler_valid;
  doppler_t                                      doppler;
  logic                                          wt_valid;
  logic                                          wt_ready;
  wt_rec_t                                       wt_rec;
  logic                                          wr_req_valid;
  logic                                          wr_req_ready;
  dma_req_t                                      wr_req;
  logic                                          wr_data_valid;
  logic                                          wr_data_ready;
  dma_wr_data_t                                  wr_data;
  logic                                          wr_rsp_valid;
  logic                                          wr_rsp_ready;
  dma_wr_rsp_t                                   wr_rsp;
  logic                                          rec_valid;
  logic                                          rec_ready;
  rec_event_t                                    rec_event;
  logic             [       31:0]                cnt_reports;
  logic             [       31:0]                cnt_report_drop;
  int                                            done_base;
  int                                            drop_base;
  logic             [NUM_CTX-1:0]                busy;

  tce_report #(
      .CFG(CFG)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctx_cfg        (ctx_cfg),
      .ctx_flush      (ctx_flush),
      .user_abort     (user_abort),
      .report_enable  (report_enable),
      .port_timing    (port_timing),
      .est_choice     (est_choice),
      .quality_valid  (quality_valid),
      .quality        (quality),
      .doppler_valid  (doppler_valid),
      .doppler        (doppler),
      .wt_valid       (wt_valid),
      .wt_ready       (wt_ready),
      .wt_rec         (wt_rec),
      .wr_req_valid   (wr_req_valid),
      .wr_req_ready   (wr_req_ready),
      .wr_req         (wr_req),
      .wr_data_valid  (wr_data_valid),
      .wr_data_ready  (wr_data_ready),
      .wr_data        (wr_data),
      .wr_rsp_valid   (wr_rsp_valid),
      .wr_rsp_ready   (wr_rsp_ready),
      .wr_rsp         (wr_rsp),
      .rec_valid      (rec_valid),
      .rec_ready      (rec_ready),
      .rec_event      (rec_event),
      .cnt_reports    (cnt_reports),
      .cnt_report_drop(cnt_report_drop),
      .busy           (busy)
  );

  int errors;
  int unsigned seed;

  function automatic int urand(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // --------------------------------------------------------------------------
  // Memory and write client model
  // --------------------------------------------------------------------------
  logic  [127:0] memory      [addr_t];
  int            write_count [addr_t];
  addr_t         error_base;
  addr_t         error_limit;
  int            ready_pct;

  typedef struct {
    logic [DMA_TAG_W-1:0] tag;
    bit                   error;
    int                   due;
  } pending_rsp_t;

  pending_rsp_t rsp_q       [      $];
  int           outstanding [NUM_CTX];
  int           cycle;
  int           done_pulses;
  int           drop_pulses;
  rec_event_t   records     [      $];

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    wr_req_ready  <= rst_n && (urand(0, 99) < ready_pct);
    wr_data_ready <= rst_n && (urand(0, 99) < ready_pct);
    rec_ready     <= urand(0, 3) != 0;
  end

  // Queue requests as they are accepted. A request may be accepted before the
  // last data beat of the burst ahead of it, as tce_dma allows.
  dma_req_t req_q[$];

  always @(posedge clk) begin
    if (rst_n && wr_req_valid && wr_req_ready) begin
      req_q.push_back(wr_req);
      outstanding[wr_req.tag[USER_W]]++;
    end
  end

  // Take the data beats of each request in order
  initial begin
    forever begin
      dma_req_t     req;
      bit           failed;
      pending_rsp_t rsp;
      int           beat;
      @(posedge clk);
      if (!(rst_n && wr_data_valid && wr_data_ready)) continue;
      if (req_q.size() == 0) begin
        $display("ERROR: data beat without a request");
        errors++;
        continue;
      end
      req = req_q[0];
      failed = 0;
      beat = 0;
      forever begin
        addr_t address;
        address = req.addr + addr_t'(16 * beat);
        if (address >= error_base && address < error_limit) failed = 1;
        else begin
          memory[address] = wr_data.data;
          if (write_count.exists(address)) write_count[address]++;
          else write_count[address] = 1;
        end
        if (wr_data.last !== (beat == int'(req.beats) - 1)) begin
          $display("ERROR: last flag wrong on beat %0d of %0d", beat, req.beats);
          errors++;
        end
        beat++;
        if (beat == int'(req.beats)) break;
        do @(posedge clk); while (!(wr_data_valid && wr_data_ready));
      end
      void'(req_q.pop_front());
      rsp.tag   = req.tag;
      rsp.error = failed;
      rsp.due   = cycle + urand(2, 40);
      rsp_q.push_back(rsp);
    end
  end

  // Answer in request order after a delay
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_rsp_valid <= 1'b0;
    end else if (wr_rsp_valid && wr_rsp_ready) begin
      wr_rsp_valid <= 1'b0;
      outstanding[wr_rsp.tag[USER_W]]--;
    end else if (!wr_rsp_valid && rsp_q.size() != 0 && rsp_q[0].due <= cycle) begin
      pending_rsp_t rsp;
      rsp = rsp_q.pop_front();
      wr_rsp_valid <= 1'b1;
      wr_rsp.tag   <= rsp.tag;
      wr_rsp.error <= rsp.error;
    end
  end

  // A context with a write in flight must stay busy
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (outstanding[c] != 0 && !busy[c]) begin
          $display("ERROR: context %0d not busy with %0d writes outstanding", c, outstanding[c]);
          errors++;
        end
      end
      done_pulses = int'(cnt_reports) - done_base;
      drop_pulses = int'(cnt_report_drop) - drop_base;
      if (rec_valid && rec_ready) records.push_back(rec_event);
    end
  end

  // --------------------------------------------------------------------------
  // Slot stimulus and the expected image
  // --------------------------------------------------------------------------
  logic [127:0] expected    [ addr_t];
  int           num_users;
  int           epoch_count [NUM_CTX];
  int           pilots      [      2];
  int           failed_user;

  function automatic addr_t report_base(int u);
    return addr_t'(40'h10_0000) + addr_t'(u) * addr_t'(40'h1000) + addr_t'(16 * urand(0, 3));
  endfunction

  task automatic make_slot(int c, bit with_error);
    int prb;
    epoch_count[c]++;
    ctx_cfg[c] = '0;
    ctx_cfg[c].valid = 1'b1;
    ctx_cfg[c].loaded = 1'b1;
    ctx_cfg[c].epoch = epoch_t'(epoch_count[c]);
    ctx_cfg[c].slot = slot_t'(urand(0, 255));
    ctx_cfg[c].job_id = $urandom;
    pilots[0] = urand(0, 5);
    pilots[1] = urand(pilots[0] + 1, 13);
    ctx_cfg[c].pilot_mask[pilots[0]] = 1'b1;
    ctx_cfg[c].pilot_mask[pilots[1]] = 1'b1;
    num_users = urand(1, 5);
    prb = urand(0, 3);
    failed_user = with_error ? urand(0, num_users - 1) : -1;
    for (int u = 0; u < num_users; u++) begin
      ctx_cfg[c].users[u].valid = 1'b1;
      ctx_cfg[c].users[u].reject = REJ_NONE;
      ctx_cfg[c].users[u].prb_start = prb_t'(prb);
      ctx_cfg[c].users[u].prb_count = prb_t'(urand(1, 7));
      ctx_cfg[c].users[u].sym_first = '0;
      ctx_cfg[c].users[u].sym_last = 4'd13;
      ctx_cfg[c].users[u].layers = 3'(urand(1, 2));
      ctx_cfg[c].users[u].report_addr = (urand(0, 5) == 0) ? '0 : report_base(u);
      prb += int'(ctx_cfg[c].users[u].prb_count) + urand(0, 2);
      for (int q = 0; q < MAX_PORTS; q++) begin
        port_timing[c][u][q].valid = q < int'(ctx_cfg[c].users[u].layers);
        port_timing[c][u][q].phase_step = phase_t'($urandom);
      end
      for (int p = 0; p < MAX_PILOT_SYMS; p++) begin
        est_choice[c][u][p] = est_choice_t'($bits(est_choice_t)'($urandom));
        est_choice[c][u][p].valid = urand(0, 3) != 0;
      end
    end
    if (failed_user >= 0) begin
      error_base  = ctx_cfg[c].users[failed_user].report_addr;
      error_limit = (error_base == '0) ? '0 : error_base + addr_t'(16 * 22);
    end else begin
      error_base  = '0;
      error_limit = '0;
    end
    for (int u = num_users; u < MAX_USERS; u++) begin
      for (int q = 0; q < MAX_PORTS; q++) port_timing[c][u][q] = '0;
    end
  endtask

  function automatic bit reporting(int c, int u);
    return report_enable && u < num_users && ctx_cfg[c].users[u].report_addr != '0;
  endfunction

  function automatic void expect_beat(int c, int u, int beat, logic [127:0] data);
    if (!reporting(c, u)) return;
    expected[ctx_cfg[c].users[u].report_addr+addr_t'(16*beat)] = data;
  endfunction

  // Measurement pass results of one pilot symbol
  task automatic send_quality(int c, int p);
    for (int u = 0; u < num_users; u++) begin
      for (int q = 0; q < int'(ctx_cfg[c].users[u].layers); q++) begin
        logic [127:0] data;
        @(negedge clk);
        quality_valid = 1'b1;
        quality = '0;
        quality.ctx = ctx_t'(c);
        quality.user = user_t'(u);
        quality.port = port_t'(q);
        quality.pidx = pidx_t'(p);
        quality.snr = SNR_W'(urand(-320, 800));
        quality.snr_state = meas_state_e'(urand(0, 3));
        quality.delay_spread = SPREAD_W'(urand(0, 542));
        quality.ds_state = meas_state_e'(urand(0, 3));
        data = '0;
        data[11:0] = quality.snr;
        data[13:12] = quality.snr_state;
        data[27:16] = quality.delay_spread;
        data[29:28] = quality.ds_state;
        data[32] = 1'b1;
        expect_beat(c, u, 2 + 4 * p + q, data);
      end
    end
    @(negedge clk);
    quality_valid = 1'b0;
  endtask

  // Weight records of one estimation pass, one or two PRBs a segment
  task automatic send_records(int c, int p);
    wt_rec_t recs[$];
    int seg;
    seg = 0;
    for (int u = 0; u < num_users; u++) begin
      int k;
      k = 0;
      while (k < int'(ctx_cfg[c].users[u].prb_count)) begin
        wt_rec_t r;
        logic [127:0] data;
        int count;
        count = (k + 1 < int'(ctx_cfg[c].users[u].prb_count) && urand(0, 1) == 1) ? 2 : 1;
        r = '0;
        r.ctx = ctx_t'(c);
        r.pidx = pidx_t'(p);
        r.seg = seg_t'(seg);
        r.entry.prb_first = prb_t'(int'(ctx_cfg[c].users[u].prb_start) + k);
        r.entry.prb_count = 2'(count);
        r.fallback = urand(0, 7) == 0;
        data = '0;
        for (int l = 0; l < int'(ctx_cfg[c].users[u].layers); l++) begin
          r.entry.layer_valid[l] = 1'b1;
          r.entry.layer_user[l] = user_t'(u);
          r.entry.layer_port[l] = port_t'(int'(ctx_cfg[c].users[u].layers) - 1 - l);
          r.nv_mant[l] = mant_t'($urandom);
          r.nv_exp[l] = bfp_exp_t'($urandom);
          r.layer_fault[l] = urand(0, 9) == 0;
          data[24*int'(r.entry.layer_port[l])+:16] = r.nv_mant[l];
          data[24*int'(r.entry.layer_port[l])+16+:7] = r.nv_exp[l];
          data[24*int'(r.entry.layer_port[l])+23] = 1'b1;
          data[104+int'(r.entry.layer_port[l])] = r.layer_fault[l];
        end
        data[103:96] = 8'(seg);
        data[108] = r.fallback;
        data[109] = 1'b1;
        for (int i = 0; i < count; i++)
        expect_beat(c, u, 22 + p * int'(ctx_cfg[c].users[u].prb_count) + k + i, data);
        recs.push_back(r);
        k += count;
        seg++;
      end
    end
    recs[recs.size()-1].last = 1'b1;
    foreach (recs[i]) begin
      @(negedge clk);
      while (urand(0, 2) == 0) @(negedge clk);
      wt_valid = 1'b1;
      wt_rec   = recs[i];
      @(posedge clk);
      while (!wt_ready) @(posedge clk);
      @(negedge clk);
      wt_valid = 1'b0;
    end
  endtask

  // Doppler of every user after a pass
  task automatic send_doppler(int c, int p);
    for (int u = 0; u < MAX_USERS; u++) begin
      logic [127:0] data;
      @(negedge clk);
      doppler_valid = 1'b1;
      doppler.ctx = ctx_t'(c);
      doppler.user = user_t'(u);
      doppler.pidx = pidx_t'(p);
      doppler.rho = RHO_W'($urandom);
      doppler.rho_valid = 1'($urandom);
      data = '0;
      data[15:0] = (p == 0) ? '0 : doppler.rho;
      data[19] = (p != 0) && doppler.rho_valid;
      if (est_choice[c][u][p].valid) begin
        data[18:16] = est_choice[c][u][p].est;
        data[22:20] = est_choice[c][u][p].reason;
        data[23] = 1'b1;
      end
      data[32] = 1'b1;
      if (u < num_users) expect_beat(c, u, 18 + p, data);
    end
    @(negedge clk);
    doppler_valid = 1'b0;
  endtask

  function automatic void expect_headers(int c);
    for (int u = 0; u < num_users; u++) begin
      logic [127:0] head;
      logic [127:0] timing;
      head = '0;
      head[7:0] = ctx_cfg[c].slot;
      head[11:8] = 4'(u);
      head[14:12] = ctx_cfg[c].users[u].layers;
      head[15] = 1'b1;
      head[18:16] = 3'd2;
      head[40:32] = ctx_cfg[c].users[u].prb_start;
      head[56:48] = ctx_cfg[c].users[u].prb_count;
      head[95:64] = ctx_cfg[c].job_id;
      timing = '0;
      for (int q = 0; q < MAX_PORTS; q++) begin
        timing[16*q+:16] = port_timing[c][u][q].phase_step;
        timing[64+q] = port_timing[c][u][q].valid;
      end
      expect_beat(c, u, 0, head);
      expect_beat(c, u, 1, timing);
    end
  endfunction

  // Compare the memory with the expected image
  task automatic check_image(int c, string name);
    int checked;
    checked = 0;
    foreach (expected[a]) begin
      bit in_error;
      in_error = a >= error_base && a < error_limit;
      if (failed_user >= 0 && reporting(
              c, failed_user
          ) && a >= ctx_cfg[c].users[failed_user].report_addr &&
              a < ctx_cfg[c].users[failed_user].report_addr + addr_t'(40'h1000)) begin
        // A dropped report may hold any prefix of its beats, but never its header
        if (a == ctx_cfg[c].users[failed_user].report_addr && memory.exists(a)) begin
          $display("ERROR: %s: header of the dropped report written", name);
          errors++;
        end
        continue;
      end
      if (in_error) continue;
      if (!memory.exists(a)) begin
        $display("ERROR: %s: beat at %h never written", name, a);
        errors++;
      end else if (memory[a] !== expected[a]) begin
        $display("ERROR: %s: beat at %h is %h, expected %h", name, a, memory[a], expected[a]);
        errors++;
      end else if (write_count[a] != 1) begin
        $display("ERROR: %s: beat at %h written %0d times", name, a, write_count[a]);
        errors++;
      end
      checked++;
    end
    foreach (memory[a]) begin
      if (!expected.exists(a)) begin
        $display("ERROR: %s: unexpected write at %h", name, a);
        errors++;
      end
    end
    $display("%s: %0d beats checked, %0d writes", name, checked, memory.size());
  endtask

  task automatic wait_idle(int c);
    int n;
    n = 0;
    while ((busy[c] || rsp_q.size() != 0) && n < 50000) begin
      @(posedge clk);
      n++;
    end
    if (busy[c]) begin
      $display("ERROR: context %0d still busy", c);
      errors++;
    end
  endtask

  task automatic clear_image();
    memory.delete();
    write_count.delete();
    expected.delete();
    records.delete();
    done_base   = int'(cnt_reports);
    drop_base   = int'(cnt_report_drop);
    done_pulses = 0;
    drop_pulses = 0;
  endtask

  task automatic release_ctx(int c);
    @(negedge clk);
    ctx_cfg[c].valid = 1'b0;
    @(negedge clk);
  endtask

  // One slot end to end
  task automatic run_slot(int c, bit enable, bit with_error);
    int expected_done;
    clear_image();
    report_enable = enable;
    make_slot(c, with_error);
    $display("%0t Slot on ctx %0d: %0d users, reports %0s%0s", $time, c, num_users,
             enable ? "on" : "off", with_error ? ", one report fails" : "");
    repeat (3) @(negedge clk);
    for (int p = 0; p < 2; p++) begin
      send_quality(c, p);
      send_records(c, p);
      send_doppler(c, p);
    end
    expect_headers(c);
    wait_idle(c);
    check_image(c, "slot");
    expected_done = 0;
    for (int u = 0; u < num_users; u++) begin
      if (reporting(c, u) && u != failed_user) expected_done++;
      if (reporting(c, u) && u == failed_user) expected_done++;
    end
    if (failed_user >= 0 && reporting(c, failed_user)) begin
      expected_done--;
      if (drop_pulses != 1 || records.size() != 1 || records[0].code != REC_REPORT_ERROR
          || int'(records[0].user) != failed_user || records[0].slot != ctx_cfg[c].slot) begin
        $display("ERROR: dropped report gave %0d drops and %0d records", drop_pulses,
                 records.size());
        errors++;
      end
    end else if (drop_pulses != 0 || records.size() != 0) begin
      $display("ERROR: %0d drops and %0d records without a write error", drop_pulses,
               records.size());
      errors++;
    end
    if (done_pulses != expected_done) begin
      $display("ERROR: %0d reports done, expected %0d", done_pulses, expected_done);
      errors++;
    end
    release_ctx(c);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    errors = 0;
    cycle = 0;
    ready_pct = 100;
    rst_n = 1'b0;
    ctx_cfg = '0;
    ctx_flush = '0;
    user_abort = '0;
    report_enable = 1'b0;
    port_timing = '0;
    est_choice = '0;
    quality_valid = 1'b0;
    quality = '0;
    doppler_valid = 1'b0;
    doppler = '0;
    wt_valid = 1'b0;
    wt_rec = '0;
    error_base = '0;
    error_limit = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      outstanding[c] = 0;
      epoch_count[c] = 0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    for (int slot = 0; slot < 10; slot++) begin
      ready_pct = (slot < 2) ? 100 : urand(20, 100);
      run_slot(slot % 2, slot != 3, slot % 4 == 2);
    end

    // A flush in mid-slot leaves no header and releases the context
    clear_image();
    report_enable = 1'b1;
    make_slot(0, 0);
    $display("%0t Flush in mid-slot", $time);
    send_quality(0, 0);
    send_records(0, 0);
    @(negedge clk);
    ctx_flush[0] = 1'b1;
    @(negedge clk);
    ctx_flush[0] = 1'b0;
    ctx_cfg[0].valid = 1'b0;
    wait_idle(0);
    for (int u = 0; u < num_users; u++) begin
      if (ctx_cfg[0].users[u].report_addr != '0 && memory.exists(
              ctx_cfg[0].users[u].report_addr
          )) begin
        $display("ERROR: header written after a flush");
        errors++;
      end
    end

    // A flush that leaves the context valid, as tce_job holds it until the
    // release, must end its reporting for good
    clear_image();
    report_enable = 1'b1;
    make_slot(1, 0);
    $display("%0t Flush in mid-slot with the context kept valid", $time);
    repeat (3) @(negedge clk);
    send_quality(1, 0);
    send_records(1, 0);
    @(negedge clk);
    ctx_flush[1] = 1'b1;
    @(negedge clk);
    ctx_flush[1] = 1'b0;
    wait_idle(1);
    for (int u = 0; u < num_users; u++) begin
      if (ctx_cfg[1].users[u].report_addr != '0 && memory.exists(
              ctx_cfg[1].users[u].report_addr
          )) begin
        $display("ERROR: header written after a flush");
        errors++;
      end
    end
    release_ctx(1);

    // A context that misses its slot before or after it is loaded has no
    // report work
    for (int loaded_first = 0; loaded_first < 2; loaded_first++) begin
      clear_image();
      report_enable = 1'b1;
      make_slot(0, 0);
      $display("%0t Slot missed %0s the context is loaded", $time,
               (loaded_first != 0) ? "after" : "before");
      ctx_cfg[0].loaded = 1'(loaded_first);
      repeat (3) @(negedge clk);
      ctx_cfg[0].loaded = 1'b0;
      repeat (3) @(negedge clk);
      wait_idle(0);
      if (memory.size() != 0) begin
        $display("ERROR: report written for a missed slot");
        errors++;
      end
      release_ctx(0);
    end

    // A pilot symbol outside every user's range gets no pass, so the
    // headers follow the passes of the two pilot symbols the users hold
    clear_image();
    report_enable = 1'b1;
    make_slot(0, 0);
    ctx_cfg[0].pilot_mask = '0;
    pilots[1] = urand(pilots[0] + 1, 12);
    ctx_cfg[0].pilot_mask[pilots[0]] = 1'b1;
    ctx_cfg[0].pilot_mask[pilots[1]] = 1'b1;
    ctx_cfg[0].pilot_mask[13] = 1'b1;
    for (int u = 0; u < num_users; u++) ctx_cfg[0].users[u].sym_last = 4'(pilots[1]);
    $display("%0t Pilot mask bit 13 outside every user's range", $time);
    repeat (3) @(negedge clk);
    for (int p = 0; p < 2; p++) begin
      send_quality(0, p);
      send_records(0, p);
      send_doppler(0, p);
    end
    expect_headers(0);
    wait_idle(0);
    check_image(0, "unheld pilot symbol");
    release_ctx(0);

    // An aborted user gets no header
    clear_image();
    report_enable = 1'b1;
    make_slot(1, 0);
    $display("%0t Abort of user 0", $time);
    user_abort[1][0] = 1'b1;
    for (int p = 0; p < 2; p++) begin
      send_quality(1, p);
      send_records(1, p);
      send_doppler(1, p);
    end
    wait_idle(1);
    if (ctx_cfg[1].users[0].report_addr != '0 && memory.exists(
            ctx_cfg[1].users[0].report_addr
        )) begin
      $display("ERROR: header of an aborted user written");
      errors++;
    end
    user_abort[1][0] = 1'b0;
    release_ctx(1);

    if (errors == 0) $display("PASS tb_report");
    else $display("FAIL tb_report (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("FAIL tb_report (watchdog)");
    $finish;
  end

endmodule
