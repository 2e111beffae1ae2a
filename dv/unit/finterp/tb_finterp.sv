// Frequency interpolation testbench

// The model computes in int and longint and passes small values as int
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */

module tb_finterp;
  import tce_pkg::*;

  localparam int unsigned PASSES = 400;
  localparam longint WATCHDOG_CYCLES = 2000000;

  logic                    clk;
  logic                    rst_n;
  ctx_cfg_t  [NUM_CTX-1:0] ctx_cfg;
  logic      [NUM_CTX-1:0] ctx_flush;
  logic                    ls_est_valid;
  logic                    ls_est_ready;
  ls_est_t                 ls_est;
  logic                    chan_est_valid;
  logic                    chan_est_ready;
  chan_est_t               chan_est;
  logic                    sat_event;
  logic      [NUM_CTX-1:0] busy;

  initial clk = 1'b0;
  always #5 clk = !clk;

  tce_finterp #(
      .CFG(TCE_CFG)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctx_cfg       (ctx_cfg),
      .ctx_flush     (ctx_flush),
      .ls_est_valid  (ls_est_valid),
      .ls_est_ready  (ls_est_ready),
      .ls_est        (ls_est),
      .chan_est_valid(chan_est_valid),
      .chan_est_ready(chan_est_ready),
      .chan_est      (chan_est),
      .sat_event     (sat_event),
      .busy          (busy)
  );

  // --------------------------------------------------------------------------
  // Reference model, written from the design page
  // --------------------------------------------------------------------------
  typedef struct {
    chan_est_t est;
    bit        sat;
  } expect_t;

  expect_t expected         [int] [$];
  ls_est_t collected        [int] [$];
  expect_t received         [int] [$];
  bit      collected_average[int];
  int      expected_count;
  int      average_percent;
  int      errors;
  int      outputs_seen;
  int      sat_seen;
  int      flushes;
  int      resets;
  int      accepted_count;

  function automatic int recip(int n);
    return (2 * 65536 + n) / (2 * n);
  endfunction

  function automatic int saturate(longint value, ref bit sat);
    if (value > 32767) begin
      sat = 1;
      return 32767;
    end
    if (value < -32768) begin
      sat = 1;
      return -32768;
    end
    return int'(value);
  endfunction

  function automatic int interp_part(int h0, int h1, int sc, int p0, int span, bit hold,
                                     ref bit sat);
    longint t;
    longint f;
    longint d;
    longint r;
    t = hold ? 0 : sc - p0;
    f = t * recip(hold ? 1 : span);
    d = hold ? 0 : h1 - h0;
    r = (d * f + 32768) >>> 16;
    return saturate(h0 + r, sat);
  endfunction

  function automatic int key_of(ctx_t ctx, user_t user, port_t port);
    return (int'(ctx) << 8) | (int'(user) << 2) | int'(port);
  endfunction

  // Bundle mean of one component, from the averaging rule of the design page
  function automatic int bundle_mean(longint sum, int count);
    longint recip_value;
    recip_value = 65536 / count;
    return int'((sum * recip_value + 32768) >>> 16);
  endfunction

  // Expected outputs of one whole stream
  function automatic void model_stream(ls_est_t items[$], bit average);
    int      first_sc;
    int      last_sc;
    int      count;
    cplx16_t h        [$] [MAX_ANT];
    bit      fault    [$];
    int      pos      [$];
    first_sc = 12 * int'(ctx_cfg[items[0].ctx].users[items[0].user].prb_start);
    last_sc = first_sc + 12 * int'(ctx_cfg[items[0].ctx].users[items[0].user].prb_count) - 1;
    count = items.size();
    foreach (items[i]) begin
      cplx16_t value[MAX_ANT];
      for (int ant = 0; ant < MAX_ANT; ant++) value[ant] = items[i].h[ant];
      h.push_back(value);
      fault.push_back(items[i].fault);
      pos.push_back(int'(items[i].sc));
    end

    // Replace every estimate by its bundle mean
    if (average) begin
      int i;
      i = 0;
      while (i < count) begin
        int     j;
        longint sum_re    [MAX_ANT];
        longint sum_im    [MAX_ANT];
        bit     any_fault;
        j = i;
        any_fault = 0;
        for (int ant = 0; ant < MAX_ANT; ant++) begin
          sum_re[ant] = 0;
          sum_im[ant] = 0;
        end
        while (j < count && pos[j] / 24 == pos[i] / 24) begin
          for (int ant = 0; ant < MAX_ANT; ant++) begin
            sum_re[ant] += h[j][ant].re;
            sum_im[ant] += h[j][ant].im;
          end
          any_fault |= fault[j];
          j++;
        end
        for (int k = i; k < j; k++) begin
          for (int ant = 0; ant < MAX_ANT; ant++) begin
            h[k][ant].re = 16'(bundle_mean(sum_re[ant], j - i));
            h[k][ant].im = 16'(bundle_mean(sum_im[ant], j - i));
          end
          fault[k] = any_fault;
        end
        i = j;
      end
    end

    // Interpolate between consecutive positions
    for (int sc = first_sc; sc <= last_sc; sc++) begin
      expect_t e;
      int      i0;
      bit      hold;
      int      p0;
      int      span;
      if (count == 1) begin
        i0   = 0;
        hold = 1;
      end else begin
        hold = 0;
        i0   = 0;
        while (i0 + 2 < count && sc >= pos[i0+1]) i0++;
      end
      p0 = pos[i0];
      span = hold ? 1 : pos[i0+1] - pos[i0];
      e.sat = 0;
      e.est.ctx = items[0].ctx;
      e.est.user = items[0].user;
      e.est.port = items[0].port;
      e.est.pidx = items[count-1].pidx;
      e.est.sym = items[count-1].sym;
      e.est.sc = sc_t'(sc);
      e.est.first = (sc == first_sc);
      e.est.last = (sc == last_sc);
      e.est.fault = hold ? fault[0] : (fault[i0] || fault[i0+1]);
      for (int ant = 0; ant < MAX_ANT; ant++) begin
        e.est.h[ant].re = 16'(interp_part(h[i0][ant].re, hold ? h[i0][ant].re : h[i0+1][ant].re, sc,
                                          p0, span, hold, e.sat));
        e.est.h[ant].im = 16'(interp_part(h[i0][ant].im, hold ? h[i0][ant].im : h[i0+1][ant].im, sc,
                                          p0, span, hold, e.sat));
      end
      expected[key_of(items[0].ctx, items[0].user, items[0].port)].push_back(e);
      expected_count++;
    end
  endfunction

  // Model one accepted LS estimate
  function automatic void model_accept(ls_est_t item, bit average);
    int key;
    key = key_of(item.ctx, item.user, item.port);
    if (item.first) begin
      collected[key].delete();
      collected_average[key] = average;
    end else if (!collected.exists(key) || collected[key].size() == 0) begin
      $display("  tb error: stream %0h continues without a first position", key);
      errors++;
      return;
    end
    collected[key].push_back(item);
    if (item.last) begin
      model_stream(collected[key], collected_average[key]);
      collected[key].delete();
      match_stream(key);
    end
  endfunction

  // Compare what has arrived of a stream with what the model expects
  function automatic void match_stream(int key);
    if (!expected.exists(key) || !received.exists(key)) return;
    while (expected[key].size() > 0 && received[key].size() > 0) begin
      expect_t e;
      expect_t seen;
      e = expected[key].pop_front();
      seen = received[key].pop_front();
      expected_count--;
      if (seen.est !== e.est || seen.sat !== e.sat) begin
        if (errors < 10) begin
          $display(
              "  [%0t] error: ctx %0d user %0d port %0d sc %0d got %h sat %0d, expected %h sat %0d",
              $time, e.est.ctx, e.est.user, e.est.port, e.est.sc, seen.est, seen.sat, e.est, e.sat);
        end
        errors++;
      end
      if (e.sat) sat_seen++;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  ls_est_t send_queue[$];
  bit      in_reset;

  function automatic cplx16_t random_h(int mode, int sc, int a_re, int b_re, int a_im, int b_im);
    cplx16_t h;
    if (mode == 0) begin
      h.re = 16'($urandom_range(0, 65535));
      h.im = 16'($urandom_range(0, 65535));
    end else if (mode == 1) begin
      h.re = 16'(a_re + b_re * sc);
      h.im = 16'(a_im + b_im * sc);
    end else begin
      h.re = ($urandom_range(0, 1) != 0) ? 16'sh7fff : -16'sh8000;
      h.im = 16'($urandom_range(0, 65535));
    end
    return h;
  endfunction

  // Positions of one stream, as tce_ls would place them or at random spacing
  function automatic void make_positions(int first_sc, int last_sc, ref int pos[$]);
    int style;
    int comb;
    int offset;
    int f;
    int count;
    int last_block;
    int tries;
    pos.delete();
    style = $urandom_range(0, 3);
    if (style < 2) begin
      comb = 2 << $urandom_range(0, 2);
      offset = $urandom_range(0, comb - 1);
      f = first_sc + ((offset - first_sc) % comb + comb) % comb;
      count = 0;
      for (int sc = f; sc <= last_sc; sc += comb) count++;
      if (style == 0 || count < 4) begin
        for (int k = 0; k < count; k++) pos.push_back(f + k * comb);
      end else begin
        last_block = (count - 1) / 4;
        for (int b = 0; b < last_block; b++) pos.push_back(f + 4 * b * comb + 3 * comb / 2);
        pos.push_back(f + (count - 4) * comb + 3 * comb / 2);
      end
    end else if (style == 2) begin
      pos.push_back($urandom_range(first_sc, last_sc));
    end else begin
      for (tries = 0; tries < 50; tries++) begin
        int p;
        pos.delete();
        p = first_sc + $urandom_range(0, (last_sc - first_sc < 19) ? last_sc - first_sc : 19);
        while (p <= last_sc) begin
          pos.push_back(p);
          p += $urandom_range(1, 32);
          if ($urandom_range(0, 40) == 0) break;
        end
        if ((last_sc - pos[pos.size()-1] <= 19)
            && (pos.size() < 2 || last_sc - pos[pos.size()-2] <= 63)) begin
          break;
        end
      end
      if (tries == 50) begin
        pos.delete();
        pos.push_back(first_sc);
      end
    end
  endfunction

  // Build one estimation pass of one context
  task automatic build_pass(ctx_t ctx, int pass_index);
    int      num_users;
    int      next_prb;
    ls_est_t streams   [$] [$];
    int      pos       [$];
    int      cursor    [$];
    int      live;
    // A context is reloaded only once the unit has let it go
    forever begin
      bit queued;
      queued = 0;
      foreach (send_queue[i]) if (send_queue[i].ctx == ctx) queued = 1;
      if (!queued && !busy[ctx] && !(ls_est_valid && ls_est.ctx == ctx)) break;
      @(posedge clk);
    end
    num_users = $urandom_range(1, 6);
    next_prb  = $urandom_range(0, 20);
    for (int user = 0; user < MAX_USERS; user++) ctx_cfg[ctx].users[user] = '0;
    for (int user = 0; user < num_users; user++) begin
      int prb_count;
      int ports;
      int mode;
      int a_re;
      int b_re;
      int a_im;
      int b_im;
      prb_count = ($urandom_range(0, 3) == 0) ? 1 : $urandom_range(1, 12);
      if (next_prb + prb_count > MAX_PRB) break;
      ctx_cfg[ctx].users[user].valid = 1'b1;
      ctx_cfg[ctx].users[user].prb_start = prb_t'(next_prb);
      ctx_cfg[ctx].users[user].prb_count = prb_t'(prb_count);
      ctx_cfg[ctx].users[user].est_policy = average_percent > $urandom_range(0, 99) ?
          EST_AVERAGING : EST_LINEAR;
      ports = $urandom_range(1, 4);
      for (int port = 0; port < ports; port++) begin
        ls_est_t s[$];
        int first_sc;
        int last_sc;
        first_sc = 12 * next_prb;
        last_sc  = first_sc + 12 * prb_count - 1;
        make_positions(first_sc, last_sc, pos);
        mode = $urandom_range(0, 5);
        mode = (mode < 3) ? 0 : (mode < 5) ? 1 : 2;
        a_re = $urandom_range(0, 4000) - 2000;
        a_im = $urandom_range(0, 4000) - 2000;
        b_re = $urandom_range(0, 20) - 10;
        b_im = $urandom_range(0, 20) - 10;
        for (int i = 0; i < pos.size(); i++) begin
          ls_est_t item;
          item = '0;
          item.ctx = ctx;
          item.user = user_t'(user);
          item.port = port_t'(port);
          item.pidx = pidx_t'(pass_index % 4);
          item.sym = sym_t'(pass_index % 14);
          item.sc = sc_t'(pos[i]);
          item.first = (i == 0);
          item.last = (i == pos.size() - 1);
          item.fault = ($urandom_range(0, 30) == 0);
          for (int ant = 0; ant < MAX_ANT; ant++) begin
            item.h[ant] = random_h(mode, pos[i], a_re + 100 * ant, b_re, a_im, b_im);
          end
          s.push_back(item);
        end
        streams.push_back(s);
        cursor.push_back(0);
      end
      next_prb += prb_count + $urandom_range(0, 3);
    end

    // Interleave the streams, keeping each in order
    live = streams.size();
    while (live > 0) begin
      int pick;
      pick = $urandom_range(0, streams.size() - 1);
      if (cursor[pick] < streams[pick].size()) begin
        send_queue.push_back(streams[pick][cursor[pick]]);
        cursor[pick]++;
        if (cursor[pick] == streams[pick].size()) live--;
      end
    end
  endtask

  // Driver
  int valid_percent;
  int ready_percent;

  always @(posedge clk) begin
    if (!rst_n || in_reset) begin
      ls_est_valid <= 1'b0;
    end else begin
      if (ls_est_valid && ls_est_ready) begin
        void'(send_queue.pop_front());
      end
      if (ls_est_valid && !ls_est_ready && !ctx_flush[ls_est.ctx]) begin
        // Hold the offered transfer
      end else if (send_queue.size() > 0 && !(ls_est_valid && ls_est_ready
                                              && send_queue.size() == 0)
                   && $urandom_range(
              1, 100
          ) <= valid_percent) begin
        ls_est_valid <= 1'b1;
        ls_est <= send_queue[0];
      end else begin
        ls_est_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    chan_est_ready <= ($urandom_range(1, 100) <= ready_percent);
  end

  // Monitor and scoreboard
  always @(posedge clk) begin
    if (rst_n && !in_reset) begin
      if (ls_est_valid && ls_est_ready && !ctx_flush[ls_est.ctx]) begin
        accepted_count++;
        model_accept(ls_est, ctx_cfg[ls_est.ctx].users[ls_est.user].est_policy == EST_AVERAGING);
      end
      if (chan_est_valid && chan_est_ready) begin
        expect_t seen;
        int      key;
        key = key_of(chan_est.ctx, chan_est.user, chan_est.port);
        outputs_seen++;
        seen.est = chan_est;
        seen.sat = sat_event;
        received[key].push_back(seen);
        match_stream(key);
      end else if (sat_event) begin
        $display("  error: sat_event without a transfer");
        errors++;
      end
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (ctx_flush[ctx]) begin
          foreach (expected[key]) begin
            if ((key >> 8) == ctx) begin
              expected_count -= expected[key].size();
              expected[key].delete();
            end
          end
          foreach (collected[key]) if ((key >> 8) == ctx) collected[key].delete();
          foreach (received[key]) if ((key >> 8) == ctx) received[key].delete();
        end
      end
    end
  end

  task automatic wait_drain(int limit);
    int cycles;
    cycles = 0;
    while ((send_queue.size() > 0 || expected_count > 0 || ls_est_valid) && cycles < limit) begin
      @(posedge clk);
      cycles++;
    end
    repeat (8) @(posedge clk);
  endtask

  task automatic do_flush(ctx_t ctx);
    ls_est_t keep[$];
    @(negedge clk);
    ctx_flush[ctx] = 1'b1;
    @(posedge clk);
    #1;
    ctx_flush[ctx] = 1'b0;
    foreach (send_queue[i]) if (send_queue[i].ctx != ctx) keep.push_back(send_queue[i]);
    send_queue = keep;
    if (ls_est_valid && ls_est.ctx == ctx) ls_est_valid = 1'b0;
    if (busy[ctx]) begin
      $display("  error: busy[%0d] high in the cycle after its flush", ctx);
      errors++;
    end
    flushes++;
    $display("  [%0t] flush ctx %0d", $time, ctx);
  endtask

  // Reset in mid-traffic, with the next pass offered from the first cycle
  task automatic do_reset(ctx_t ctx, int pass_index);
    int accepted_before;
    @(negedge clk);
    in_reset = 1'b1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    send_queue.delete();
    expected.delete();
    collected.delete();
    received.delete();
    expected_count = 0;
    ls_est_valid   = 1'b0;
    build_pass(ctx, pass_index);
    ls_est = send_queue[0];
    ls_est_valid = 1'b1;
    accepted_before = accepted_count;
    rst_n = 1'b1;
    in_reset = 1'b0;
    resets++;
    // The input is ready from the first edge after reset, so the offered
    // transfer completes on the second
    repeat (2) @(posedge clk);
    #1;
    if (accepted_count != accepted_before + 1) begin
      $display("  error: no ls_est transfer in the first cycle after reset");
      errors++;
    end
    $display("  [%0t] reset", $time);
  endtask

  longint cycle_count;
  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES) begin
      $display("FAIL finterp (watchdog, %0d expected outputs left)", expected_count);
      $finish;
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("finterp: seed %0d, %0d passes", seed, PASSES);
    errors = 0;
    ctx_cfg = '0;
    ctx_flush = '0;
    ls_est_valid = 1'b0;
    ls_est = '0;
    valid_percent = 80;
    ready_percent = 80;
    average_percent = 50;
    expected_count = 0;
    in_reset = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Transfer in the first cycle after reset
    build_pass(1'b0, 0);
    wait_drain(200000);

    for (int pass = 1; pass < PASSES; pass++) begin
      ctx_t ctx;
      int   action;
      ctx = ctx_t'(pass % 2);
      valid_percent = (pass % 7 == 0) ? 100 : $urandom_range(30, 100);
      ready_percent = (pass % 5 == 0) ? 100 : $urandom_range(20, 100);
      action = $urandom_range(0, 19);
      build_pass(ctx, pass);
      if (action == 0) begin
        repeat ($urandom_range(5, 200)) @(posedge clk);
        do_flush(ctx);
      end else if (action == 1 && pass > 10) begin
        repeat ($urandom_range(5, 200)) @(posedge clk);
        do_reset(ctx, pass);
      end
      if ($urandom_range(0, 3) == 0) wait_drain(200000);
      if (pass % 50 == 0) begin
        $display("  pass %0d: %0d outputs checked, %0d flushes, %0d resets, %0d errors", pass,
                 outputs_seen, flushes, resets, errors);
      end
    end
    wait_drain(400000);

    // Measure the output rate without back-pressure, linear then averaging
    valid_percent = 100;
    ready_percent = 100;
    for (int mode = 0; mode < 2; mode++) begin
      int start_outputs;
      int busy_cycles;
      average_percent = (mode == 0) ? 0 : 100;
      build_pass(1'b0, 0);
      build_pass(1'b1, 1);
      start_outputs = outputs_seen;
      busy_cycles   = 0;
      while (send_queue.size() > 0 || expected_count > 0) begin
        @(posedge clk);
        busy_cycles++;
      end
      $display("finterp: %s, %0d outputs in %0d cycles without back-pressure",
               (mode == 0) ? "linear" : "averaging", outputs_seen - start_outputs, busy_cycles);
      if ((outputs_seen - start_outputs) * 100 < busy_cycles * 90) begin
        $display("  error: output rate below 0.9 a cycle");
        errors++;
      end
      repeat (8) @(posedge clk);
    end
    repeat (8) @(posedge clk);

    if (busy !== '0) begin
      $display("  error: busy %b at the end", busy);
      errors++;
    end
    if (expected_count != 0) begin
      $display("  error: %0d outputs missing", expected_count);
      errors++;
    end
    foreach (received[key]) begin
      if (received[key].size() != 0) begin
        $display("  error: %0d unexpected outputs of stream %0h", received[key].size(), key);
        errors++;
      end
    end
    $display("finterp: %0d outputs, %0d saturated, %0d flushes, %0d resets", outputs_seen,
             sat_seen, flushes, resets);
    if (errors == 0 && outputs_seen > 0) $display("PASS finterp");
    else $display("FAIL finterp (%0d errors)", errors);
    $finish;
  end

endmodule
