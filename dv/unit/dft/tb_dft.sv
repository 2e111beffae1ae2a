// DFT engine testbench

// The model computes in int and real, and the drivers use blocking assignments
// at the falling edge, so these warnings do not point at design faults.
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off REALCVT */
module tb_dft;
  import tce_pkg::*;

  localparam real RMS_BOUND = 0.5;
  localparam real PEAK_BOUND = 2.0;
  localparam int MIN_PEAK_MANT = 16384;
  localparam real FULL_RATE_MIN = 3.99;
  localparam int GAP_SLACK = 128;
  localparam int PRIMES[3] = '{2, 3, 5};
  localparam int STALL_SLACK = 32;
  localparam longint WATCHDOG_CYCLES = 4000000;
  localparam string NUMPY_CASES = "dv/tests/cases/dft_numpy.txt";
  localparam real PI = 3.14159265358979323846;

  logic     clk;
  logic     rst_n;
  logic     in_valid;
  logic     in_ready;
  dft_in_t  in_beat;
  logic     out_valid;
  logic     out_ready;
  dft_out_t out_beat;
  logic     busy;

  tce_dft u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_beat  (in_beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_beat (out_beat),
      .busy     (busy)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // --------------------------------------------------------------------------
  // Transaction
  // --------------------------------------------------------------------------
  class dft_case;
    int    points;
    int    beats;
    bit    inverse;
    bit    supported;
    bit [15:0] tag;
    string kind;
    int    x_re[];
    int    x_im[];
    real   want_re[];
    real   want_im[];
    bit    from_numpy;
    longint start_cycle;
  endclass

  // --------------------------------------------------------------------------
  // Model: double-precision direct DFT
  // --------------------------------------------------------------------------
  class dft_model;
    static function bit supported(int points);
      int rest;
      if (points < 12 || points > 3072 || points % 12 != 0) return 0;
      rest = points / 12;
      while (rest % 2 == 0) rest /= 2;
      while (rest % 3 == 0) rest /= 3;
      while (rest % 5 == 0) rest /= 5;
      return rest == 1;
    endfunction

    // Direct DFT, used to check the FFT below on small sizes
    static function void direct(int n, bit inverse, int x_re[], int x_im[], ref real y_re[],
                                ref real y_im[]);
      real sign;
      sign = inverse ? 1.0 : -1.0;
      y_re = new[n];
      y_im = new[n];
      for (int k = 0; k < n; k++) begin
        real acc_re;
        real acc_im;
        acc_re = 0.0;
        acc_im = 0.0;
        for (int t = 0; t < n; t++) begin
          real angle;
          angle = 2.0 * PI * ((t * k) % n) / n;
          acc_re += x_re[t] * $cos(angle) - sign * x_im[t] * $sin(angle);
          acc_im += sign * x_re[t] * $sin(angle) + x_im[t] * $cos(angle);
        end
        y_re[k] = acc_re;
        y_im[k] = acc_im;
      end
    endfunction

    // Recursive decimation-in-time FFT on the smallest prime factor
    static function void fft(int n, int top, real cos_tab[], real sin_tab[], real x_re[],
                             real x_im[], ref real y_re[], ref real y_im[]);
      int  p;
      int  m;
      real sub_re[][];
      real sub_im[][];
      y_re = new[n];
      y_im = new[n];
      if (n == 1) begin
        y_re[0] = x_re[0];
        y_im[0] = x_im[0];
        return;
      end
      p = 2;
      while (n % p != 0) p++;
      m = n / p;
      sub_re = new[p];
      sub_im = new[p];
      for (int j = 0; j < p; j++) begin
        real part_re[];
        real part_im[];
        part_re = new[m];
        part_im = new[m];
        for (int i = 0; i < m; i++) begin
          part_re[i] = x_re[p*i+j];
          part_im[i] = x_im[p*i+j];
        end
        fft(m, top, cos_tab, sin_tab, part_re, part_im, sub_re[j], sub_im[j]);
      end
      for (int k = 0; k < n; k++) begin
        real acc_re;
        real acc_im;
        acc_re = 0.0;
        acc_im = 0.0;
        for (int j = 0; j < p; j++) begin
          int index;
          index = (j * k % n) * (top / n);
          acc_re += sub_re[j][k%m] * cos_tab[index] - sub_im[j][k%m] * sin_tab[index];
          acc_im += sub_re[j][k%m] * sin_tab[index] + sub_im[j][k%m] * cos_tab[index];
        end
        y_re[k] = acc_re;
        y_im[k] = acc_im;
      end
    endfunction

    static function void compute(dft_case c);
      real cos_tab[];
      real sin_tab[];
      real x_re[];
      real x_im[];
      real sign;
      int n;
      n = c.points;
      sign = c.inverse ? 1.0 : -1.0;
      cos_tab = new[n];
      sin_tab = new[n];
      x_re = new[n];
      x_im = new[n];
      for (int i = 0; i < n; i++) begin
        cos_tab[i] = $cos(2.0 * PI * i / n);
        sin_tab[i] = sign * $sin(2.0 * PI * i / n);
        x_re[i] = c.x_re[i];
        x_im[i] = c.x_im[i];
      end
      fft(n, n, cos_tab, sin_tab, x_re, x_im, c.want_re, c.want_im);
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Generator
  // --------------------------------------------------------------------------
  class dft_gen;
    int sizes[$];
    int next_tag;

    function new();
      for (int n = 12; n <= 3072; n += 12) begin
        if (dft_model::supported(n)) sizes.push_back(n);
      end
      next_tag = 1;
    endfunction

    function dft_case make(int points, bit inverse, string kind);
      dft_case c;
      int      amp;
      c = new();
      c.points = points;
      c.inverse = inverse;
      c.kind = kind;
      c.tag = 16'(next_tag);
      next_tag++;
      c.supported = dft_model::supported(points);
      if (!c.supported) begin
        c.beats = 1 + $urandom_range(0, 5);
        c.x_re  = new[4 * c.beats];
        c.x_im  = new[4 * c.beats];
        foreach (c.x_re[i]) begin
          c.x_re[i] = $urandom_range(0, 65535) - 32768;
          c.x_im[i] = $urandom_range(0, 65535) - 32768;
        end
        return c;
      end
      c.beats = points / 4;
      c.x_re = new[points];
      c.x_im = new[points];
      amp = 32768;
      if (kind == "small") amp = 1 << $urandom_range(0, 6);
      for (int i = 0; i < points; i++) begin
        case (kind)
          "dc_max": begin
            c.x_re[i] = 32767;
            c.x_im[i] = 32767;
          end
          "dc_min": begin
            c.x_re[i] = -32768;
            c.x_im[i] = -32768;
          end
          "alternate": begin
            c.x_re[i] = (i % 2 == 0) ? 32767 : -32768;
            c.x_im[i] = (i % 2 == 0) ? -32768 : 32767;
          end
          "tone": begin
            c.x_re[i] = $rtoi(32767.0 * $cos(2.0 * PI * 5 * i / points));
            c.x_im[i] = $rtoi(32767.0 * $sin(2.0 * PI * 5 * i / points));
          end
          // Tone at word frequency N/16 in lanes 0 and 2 only, lane 2 at 45
          // degrees, so that the lane stage adds its two largest lanes in
          // phase
          "lane_peak": begin
            real phase;
            int  lane;
            lane  = i % 4;
            phase = 2.0 * PI * real'((i / 4) * (points / 16) % (points / 4)) / real'(points / 4);
            if (lane == 0) begin
              c.x_re[i] = $rtoi(23170.0 * $cos(phase));
              c.x_im[i] = $rtoi(23170.0 * $sin(phase));
            end else if (lane == 2) begin
              c.x_re[i] = $rtoi(23170.0 * ($cos(phase) - $sin(phase)));
              c.x_im[i] = $rtoi(23170.0 * ($cos(phase) + $sin(phase)));
            end else begin
              c.x_re[i] = 0;
              c.x_im[i] = 0;
            end
          end
          "impulse": begin
            c.x_re[i] = (i == 0) ? -32768 : 0;
            c.x_im[i] = (i == 0) ? -32768 : 0;
          end
          "zero": begin
            c.x_re[i] = 0;
            c.x_im[i] = 0;
          end
          default: begin
            c.x_re[i] = $urandom_range(0, 2 * amp - 1) - amp;
            c.x_im[i] = $urandom_range(0, 2 * amp - 1) - amp;
          end
        endcase
      end
      dft_model::compute(c);
      return c;
    endfunction

    function int random_size();
      return sizes[$urandom_range(0, sizes.size()-1)];
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------
  class dft_scoreboard;
    dft_case expected   [$];
    int      checked;
    int      errors;
    real     worst_rms;
    real     worst_peak;

    function void push(dft_case c);
      expected.push_back(c);
    endfunction

    function void flush();
      expected.delete();
    endfunction

    function void error(string text);
      errors++;
      if (errors <= 400) $display("ERROR: %s", text);
    endfunction

    function void check(dft_out_t beats_in[$], longint cycle);
      dft_case  c;
      real      sum_sq;
      real      peak;
      real      scale;
      real      rms;
      int       max_mant;
      dft_out_t beats      [];
      dft_out_t first_beat;
      int       frame_exp;
      int       frame_tag;
      // Copy the beats out of the queue before reading their fields
      beats = new[beats_in.size()];
      foreach (beats_in[i]) begin
        dft_out_t beat;
        beat = beats_in[i];
        beats[i] = beat;
      end
      first_beat = beats[0];
      frame_exp  = first_beat.exp;
      frame_tag  = first_beat.tag;
      if (expected.size() == 0) begin
        error($sformatf("output transform with tag %0d and no transform owed", frame_tag));
        return;
      end
      c = expected.pop_front();
      checked++;
      if (frame_tag != c.tag) begin
        error($sformatf("tag %0d where %0d was owed (N=%0d)", frame_tag, c.tag, c.points));
      end
      if (!c.supported) begin
        dft_out_t beat;
        beat = beats[0];
        if (beats.size() != 1 || !beat.unsupported || !beat.first || !beat.last ||
            frame_exp != 0 || beat.x != '0) begin
          error($sformatf(
                "unsupported size %0d answered with %0d beats, flag %0b",
                c.points,
                beats.size(),
                beat.unsupported
                ));
        end
        return;
      end
      if ($size(beats) != c.points / 4) begin
        error($sformatf("N=%0d gave %0d beats", c.points, beats.size()));
        return;
      end
      sum_sq = 0.0;
      peak = 0.0;
      max_mant = 0;
      scale = 1.0;
      for (int e = 0; e < frame_exp; e++) scale = scale / 2.0;
      for (int e = frame_exp; e < 0; e++) scale = scale * 2.0;
      for (int b = 0; b < beats.size(); b++) begin
        dft_out_t beat;
        int       beat_exp;
        beat = beats[b];
        beat_exp = beat.exp;
        if (beat.first != (b == 0) || beat.last != (b == beats.size() - 1) || beat.unsupported ||
            beat_exp != frame_exp || beat.tag != c.tag) begin
          error($sformatf("N=%0d beat %0d: first, last, flag, tag or exponent wrong", c.points, b));
        end
        for (int lane = 0; lane < 4; lane++) begin
          real err_re;
          real err_im;
          int  k;
          int  re;
          int  im;
          k = 4 * b + lane;
          re = beat.x[lane].re;
          im = beat.x[lane].im;
          err_re = re - c.want_re[k] * scale;
          err_im = im - c.want_im[k] * scale;
          sum_sq += err_re * err_re + err_im * err_im;
          if (err_re < 0) err_re = -err_re;
          if (err_im < 0) err_im = -err_im;
          if (err_re > peak) peak = err_re;
          if (err_im > peak) peak = err_im;
          if (re > max_mant) max_mant = re;
          if (-re > max_mant) max_mant = -re;
          if (im > max_mant) max_mant = im;
          if (-im > max_mant) max_mant = -im;
        end
      end
      rms = $sqrt(sum_sq / (2.0 * c.points));
      if (rms > worst_rms) worst_rms = rms;
      if (peak > worst_peak) worst_peak = peak;
      if (rms > RMS_BOUND || peak > PEAK_BOUND) begin
        error($sformatf(
              "N=%0d %s %s%s: error RMS %.3f peak %.3f LSB over bound",
              c.points,
              c.inverse ? "inverse" : "forward",
              c.kind,
              c.from_numpy ? " (numpy)" : "",
              rms,
              peak
              ));
      end
      if (c.kind != "zero" && max_mant < MIN_PEAK_MANT) begin
        error($sformatf(
              "N=%0d %s: largest mantissa %0d, block exponent not tight", c.points, c.kind, max_mant
              ));
      end
      if (c.kind == "zero" && (max_mant != 0 || frame_exp != 0)) begin
        error($sformatf(
              "N=%0d zero input gave mantissa %0d exponent %0d", c.points, max_mant, frame_exp));
      end
    endfunction
  endclass

  dft_gen        gen;
  dft_scoreboard board;
  dft_case       queue           [$];
  longint        cycle;
  int            in_gap_pct;
  int            out_stall_pct;
  longint        in_points;
  longint        out_points;
  longint        first_in_cycle;
  longint        last_in_cycle;
  longint        first_out_cycle;
  longint        last_out_cycle;
  longint        first_latency;
  dft_out_t      collected       [$];
  int            dump_fd;
  int            out_sizes       [$];
  longint        out_first       [$];
  longint        out_last        [$];
  int            stall_run;
  int            stall_max;
  bit            measure_latency;

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Driver: one beat a cycle at most, random gaps
  // --------------------------------------------------------------------------
  int      drive_beat;
  dft_case drive_case;
  logic    in_ready_seen;

  task automatic present_next();
    if (drive_case == null && queue.size() > 0) begin
      drive_case = queue.pop_front();
      drive_beat = 0;
    end
    if (drive_case == null || ($urandom_range(0, 99) < in_gap_pct)) begin
      in_valid = 1'b0;
      in_beat  = '0;
      return;
    end
    in_valid        = 1'b1;
    in_beat         = '0;
    in_beat.points  = 12'(drive_case.points);
    in_beat.inverse = drive_case.inverse;
    in_beat.tag     = drive_case.tag;
    in_beat.first   = drive_beat == 0;
    in_beat.last    = drive_beat == drive_case.beats - 1;
    if (drive_beat != 0) begin
      in_beat.points  = 12'($urandom_range(0, 4095));
      in_beat.inverse = 1'($urandom_range(0, 1));
    end
    for (int lane = 0; lane < 4; lane++) begin
      in_beat.x[lane].re = 16'(drive_case.x_re[4*drive_beat+lane]);
      in_beat.x[lane].im = 16'(drive_case.x_im[4*drive_beat+lane]);
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid = 1'b0;
    end else if (!in_valid || in_ready_seen) begin
      present_next();
    end
    out_ready = ($urandom_range(0, 99) >= out_stall_pct);
  end

  always @(posedge clk) begin
    in_ready_seen = 1'b0;
    if (rst_n && in_valid && in_ready) begin
      in_ready_seen = 1'b1;
      if (drive_beat == 0) begin
        drive_case.start_cycle = cycle;
        board.push(drive_case);
      end
      if (first_in_cycle < 0) first_in_cycle = cycle;
      last_in_cycle = cycle;
      in_points += 4;
      drive_beat++;
      if (drive_beat == drive_case.beats) drive_case = null;
    end
  end

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (out_beat.first && collected.size() != 0) begin
        board.error("first beat inside a transform");
        collected.delete();
      end
      if (first_out_cycle < 0) first_out_cycle = cycle;
      last_out_cycle = cycle;
      out_points += 4;
      collected.push_back(out_beat);
      if (dump_fd != 0) begin
        dft_out_t beat;
        int       value;
        beat  = out_beat;
        value = beat.exp;
        $fwrite(dump_fd, "%0d %0d", beat.tag, value);
        for (int lane = 0; lane < 4; lane++) begin
          value = beat.x[lane].re;
          $fwrite(dump_fd, " %0d", value);
          value = beat.x[lane].im;
          $fwrite(dump_fd, " %0d", value);
        end
        $fwrite(dump_fd, "\n");
      end
      if (out_beat.first) out_first.push_back(cycle);
      if (out_beat.last) begin
        out_last.push_back(cycle);
        out_sizes.push_back(board.expected.size() > 0 ? board.expected[0].points : 0);
      end
      if (out_beat.first && measure_latency && board.expected.size() > 0) begin
        first_latency = cycle - board.expected[0].start_cycle;
      end
      if (out_beat.last) begin
        board.check(collected, cycle);
        collected.delete();
      end
    end
  end

  // Measure the longest run of in_ready low against a waiting beat
  always @(posedge clk) begin
    if (rst_n && in_valid && !in_ready) begin
      stall_run++;
      if (stall_run > stall_max) stall_max = stall_run;
    end else begin
      stall_run = 0;
    end
  end

  // Check the reset rule and in_ready
  always @(posedge clk) begin
    if (!rst_n && (in_ready || out_valid)) begin
      board.error("in_ready or out_valid high in reset");
    end
  end

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  task automatic wait_idle(string phase);
    longint start;
    start = cycle;
    while (queue.size() > 0 || drive_case != null || board.expected.size() > 0 || busy) begin
      @(posedge clk);
      if (cycle - start > WATCHDOG_CYCLES) begin
        board.error($sformatf("%s: hang, %0d transforms owed", phase, board.expected.size()));
        return;
      end
    end
    repeat (5) @(posedge clk);
  endtask

  // Release reset with the next transform already presented
  task automatic reset_dut(int cycles, dft_case follow);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    board.flush();
    queue.delete();
    drive_case = null;
    collected.delete();
    queue.push_back(follow);
    rst_n = 1'b1;
    in_ready_seen = 1'b0;
    present_next();
  endtask

  task automatic start_measure();
    in_points = 0;
    out_points = 0;
    first_in_cycle = -1;
    first_out_cycle = -1;
  endtask

  task automatic phase_sizes();
    int start_errors;
    start_errors = board.errors;
    in_gap_pct = 10;
    out_stall_pct = 20;
    foreach (gen.sizes[i]) begin
      queue.push_back(gen.make(gen.sizes[i], 1'b0, "random"));
      queue.push_back(gen.make(gen.sizes[i], 1'b1, "random"));
      if (i % 13 == 12) begin
        $display("sizes: queued up to N=%0d", gen.sizes[i]);
      end
    end
    wait_idle("sizes");
    $display("sizes: %0d sizes in both directions, %0d errors, worst RMS %.3f peak %.3f LSB",
             gen.sizes.size(), board.errors - start_errors, board.worst_rms, board.worst_peak);
  endtask

  task automatic phase_fullscale();
    string kinds[] = '{
        "dc_max",
        "dc_min",
        "alternate",
        "tone",
        "lane_peak",
        "impulse",
        "zero",
        "small"
    };
    int fs_sizes[] = '{12, 24, 36, 60, 1536, 2916, 3000, 3072};
    int start_errors;
    start_errors = board.errors;
    in_gap_pct = 0;
    out_stall_pct = 10;
    foreach (fs_sizes[s]) begin
      foreach (kinds[k]) begin
        queue.push_back(gen.make(fs_sizes[s], 1'b0, kinds[k]));
        queue.push_back(gen.make(fs_sizes[s], 1'b1, kinds[k]));
      end
    end
    wait_idle("fullscale");
    $display("fullscale: %0d patterns on %0d sizes, %0d errors", kinds.size(), fs_sizes.size(),
             board.errors - start_errors);
  endtask

  task automatic phase_rate(int points, int count, string label, output real rate_in,
                            output real rate_out);
    in_gap_pct = 0;
    out_stall_pct = 0;
    start_measure();
    for (int i = 0; i < count; i++) begin
      int n;
      n = (points == 0) ? gen.random_size() : points;
      queue.push_back(gen.make(n, 1'($urandom_range(0, 1)), "random"));
    end
    wait_idle(label);
    rate_in  = real'(in_points) / real'(last_in_cycle - first_in_cycle + 1);
    rate_out = real'(out_points) / real'(last_out_cycle - first_out_cycle + 1);
    $display("rate: %s, %0d transforms, %0d points, input %.3f and output %.3f points a cycle",
             label, count, in_points, rate_in, rate_out);
  endtask

  task automatic phase_stream();
    real rate_in;
    real rate_out;
    int  start_errors;
    start_errors = board.errors;
    phase_rate(12, 400, "N=12 back to back", rate_in, rate_out);
    if (rate_in < FULL_RATE_MIN || rate_out < FULL_RATE_MIN) begin
      board.error($sformatf("N=12 stream below full rate: %.3f in, %.3f out", rate_in, rate_out));
    end
    phase_rate(3072, 6, "N=3072 back to back", rate_in, rate_out);
    if (rate_in < FULL_RATE_MIN || rate_out < FULL_RATE_MIN) begin
      board.error($sformatf("N=3072 stream below full rate: %.3f in, %.3f out", rate_in, rate_out));
    end
    phase_rate(0, 60, "mixed sizes and directions back to back", rate_in, rate_out);
    $display("stream: %0d errors", board.errors - start_errors);
  endtask

  // Count the radix stages of a size, radix 4 first as in the plan
  function automatic int radix_stages(int points);
    int rest;
    int count;
    rest  = points / 4;
    count = 0;
    while (rest % 4 == 0) begin
      rest /= 4;
      count++;
    end
    foreach (PRIMES[i]) begin
      while (rest % PRIMES[i] == 0) begin
        rest /= PRIMES[i];
        count++;
      end
    end
    return count;
  endfunction

  // Output gap allowed between a transform of first_n points and the next of
  // next_n points, less the slack
  function automatic int gap_bound(int first_n, int next_n);
    int first_k;
    int next_k;
    int bound;
    first_k = radix_stages(first_n);
    next_k  = radix_stages(next_n);
    bound   = 0;
    if (next_n > first_n) bound += (next_k + 1) * (next_n - first_n);
    if (next_k > first_k) bound += (next_k - first_k) * next_n;
    return bound / 4;
  endfunction

  // Mixed sizes back to back against the stated gaps
  task automatic phase_gap();
    int pick         [] = '{12, 24, 36, 60, 120, 240, 384, 768, 1536, 2916, 3072};
    int start_errors;
    int worst_excess;
    int largest;
    int sizes        [$                                                           ];
    start_errors = board.errors;
    in_gap_pct = 0;
    out_stall_pct = 0;
    out_sizes.delete();
    out_first.delete();
    out_last.delete();
    stall_max = 0;
    largest   = 0;
    for (int i = 0; i < 80; i++) begin
      int n;
      n = (i % 20 < 3) ? 3072 : pick[$urandom_range(0, pick.size()-1)];
      if (i % 20 >= 3 && i % 20 < 12) n = 12;
      queue.push_back(gen.make(n, 1'($urandom_range(0, 1)), "random"));
      if (n > largest) largest = n;
    end
    wait_idle("gap");
    worst_excess = -1000000;
    for (int i = 1; i < out_sizes.size(); i++) begin
      int gap;
      int allowed;
      gap = int'(out_first[i] - out_last[i-1] - 1);
      allowed = gap_bound(out_sizes[i-1], out_sizes[i]);
      if (gap - allowed > worst_excess) worst_excess = gap - allowed;
      if (gap > allowed + GAP_SLACK) begin
        board.error($sformatf(
                    "gap: %0d idle output cycles from N=%0d to N=%0d, bound %0d",
                    gap,
                    out_sizes[i-1],
                    out_sizes[i],
                    allowed + GAP_SLACK
                    ));
      end
    end
    $display("gap: %0d transforms, output gap at most %0d cycles over the stated bound",
             out_sizes.size(), worst_excess);
    $display("gap: longest run of in_ready low %0d cycles, bound %0d", stall_max,
             largest / 4 + STALL_SLACK);
    if (stall_max > largest / 4 + STALL_SLACK) board.error("gap: input held too long");
    $display("gap: %0d errors", board.errors - start_errors);
  endtask

  task automatic phase_latency();
    int sizes[] = '{12, 384, 3072};
    foreach (sizes[i]) begin
      in_gap_pct = 0;
      out_stall_pct = 0;
      measure_latency = 1'b1;
      queue.push_back(gen.make(sizes[i], 1'b0, "random"));
      wait_idle("latency");
      measure_latency = 1'b0;
      $display("latency: N=%0d first input beat to first output beat %0d cycles", sizes[i],
               first_latency);
    end
  endtask

  task automatic phase_backpressure();
    int start_errors;
    start_errors = board.errors;
    in_gap_pct = 20;
    out_stall_pct = 50;
    for (int i = 0; i < 40; i++) begin
      queue.push_back(gen.make(gen.random_size(), 1'($urandom_range(0, 1)), "random"));
    end
    wait_idle("backpressure");
    $display("backpressure: 40 transforms with half the output cycles stalled, %0d errors",
             board.errors - start_errors);
  endtask

  task automatic phase_unsupported();
    int bad[] = '{0, 4, 8, 84, 100, 156, 3084, 4092, 4095, 13};
    int start_errors;
    start_errors = board.errors;
    in_gap_pct = 10;
    out_stall_pct = 20;
    foreach (bad[i]) begin
      queue.push_back(gen.make(gen.random_size(), 1'($urandom_range(0, 1)), "random"));
      queue.push_back(gen.make(bad[i], 1'($urandom_range(0, 1)), "random"));
    end
    queue.push_back(gen.make(12, 1'b0, "random"));
    wait_idle("unsupported");
    $display("unsupported: %0d unsupported sizes among supported ones, %0d errors", bad.size(),
             board.errors - start_errors);
  endtask

  task automatic phase_reset();
    int start_errors;
    dft_case follow;
    start_errors = board.errors;
    in_gap_pct = 0;
    out_stall_pct = 0;

    // Reset while the input is in mid-transform
    queue.push_back(gen.make(3072, 1'b0, "random"));
    repeat (300) @(posedge clk);
    follow = gen.make(60, 1'b1, "random");
    reset_dut(3, follow);
    if (!in_valid) board.error("reset: first transform after reset not presented");
    wait_idle("reset in input");
    $display("reset: in mid-input, then a transform in the first cycle after reset, checked");

    // Reset while the output is in mid-transform
    out_stall_pct = 30;
    queue.push_back(gen.make(2880, 1'b1, "random"));
    queue.push_back(gen.make(1200, 1'b0, "random"));
    while (!(out_valid && out_ready)) @(posedge clk);
    repeat (50) @(posedge clk);
    reset_dut(2, gen.make(3072, 1'b0, "random"));
    queue.push_back(gen.make(12, 1'b1, "random"));
    wait_idle("reset in output");
    $display("reset: in mid-output, then two transforms, %0d errors", board.errors - start_errors);
  endtask

  task automatic phase_numpy();
    int fd;
    int count;
    int start_errors;
    start_errors = board.errors;
    fd = $fopen(NUMPY_CASES, "r");
    if (fd == 0) begin
      board.error($sformatf("cannot open %s", NUMPY_CASES));
      return;
    end
    in_gap_pct = 5;
    out_stall_pct = 10;
    count = 0;
    while (!$feof(
        fd
    )) begin
      int      points;
      int      inverse;
      dft_case c;
      string   header;
      if ($fgets(header, fd) == 0) break;
      if (header.len() > 0 && header[0] == "#") continue;
      if ($sscanf(header, "case %d %d", points, inverse) != 2) break;
      c = new();
      c.points = points;
      c.inverse = inverse[0];
      c.kind = "numpy";
      c.from_numpy = 1'b1;
      c.supported = 1'b1;
      c.beats = points / 4;
      c.tag = 16'(gen.next_tag);
      gen.next_tag++;
      c.x_re = new[points];
      c.x_im = new[points];
      c.want_re = new[points];
      c.want_im = new[points];
      for (int i = 0; i < points; i++) begin
        int  xr;
        int  xi;
        real yr;
        real yi;
        void'($fscanf(fd, "%d %d %f %f\n", xr, xi, yr, yi));
        c.x_re[i] = xr;
        c.x_im[i] = xi;
        c.want_re[i] = yr;
        c.want_im[i] = yi;
      end
      queue.push_back(c);
      count++;
    end
    $fclose(fd);
    if (count == 0) board.error("no NumPy cases read");
    wait_idle("numpy");
    $display("numpy: %0d cases from %s checked against numpy.fft, %0d errors", count, NUMPY_CASES,
             board.errors - start_errors);
  endtask

  // Check the model's FFT against its direct DFT
  task automatic phase_model();
    real worst;
    worst = 0.0;
    foreach (gen.sizes[i]) begin
      dft_case c;
      real     ref_re[];
      real     ref_im[];
      if (gen.sizes[i] > 720) continue;
      for (int inverse = 0; inverse < 2; inverse++) begin
        c = gen.make(gen.sizes[i], 1'(inverse), "random");
        dft_model::direct(c.points, c.inverse, c.x_re, c.x_im, ref_re, ref_im);
        foreach (ref_re[k]) begin
          real diff;
          diff = ref_re[k] - c.want_re[k];
          if (diff < 0) diff = -diff;
          if (diff > worst) worst = diff;
          diff = ref_im[k] - c.want_im[k];
          if (diff < 0) diff = -diff;
          if (diff > worst) worst = diff;
        end
      end
    end
    $display("model: FFT against direct DFT up to N=720, largest difference %.2e", worst);
    if (worst > 1e-3) board.error("model FFT disagrees with the direct DFT");
  endtask

  task automatic phase_sweep(int count);
    int start_errors;
    start_errors = board.errors;
    in_gap_pct = 5;
    out_stall_pct = 25;
    for (int i = 0; i < count; i++) begin
      queue.push_back(gen.make(gen.random_size(), 1'($urandom_range(0, 1)), "random"));
      if (i % 50 == 49) begin
        wait_idle("sweep");
        $display("sweep: %0d of %0d transforms", i + 1, count);
      end
    end
    wait_idle("sweep");
    $display("sweep: %0d transforms, %0d errors", count, board.errors - start_errors);
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    int    seed;
    int    count;
    string test;
    string dump_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("count=%d", count)) count = 500;
    dump_fd = 0;
    if ($value$plusargs("dump=%s", dump_name)) dump_fd = $fopen(dump_name, "w");
    void'($urandom(seed));
    gen = new();
    board = new();
    cycle = 0;
    in_valid = 1'b0;
    in_beat = '0;
    out_ready = 1'b0;
    measure_latency = 1'b0;
    start_measure();
    $display("tb_dft: seed %0d, test %s, %0d supported sizes", seed, test, gen.sizes.size());

    // Make an edge on rst_n before the first clock edge
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    if (test == "sweep") begin
      phase_sweep(count);
    end else if (test == "fullscale") begin
      phase_fullscale();
    end else if (test == "gap") begin
      phase_gap();
    end else if (test == "numpy") begin
      phase_numpy();
    end else if (test == "one") begin
      int    size;
      int    repeats;
      int    size2;
      int    alt;
      string kind;
      if (!$value$plusargs("size=%d", size)) size = 12;
      if (!$value$plusargs("kind=%s", kind)) kind = "random";
      if (!$value$plusargs("repeats=%d", repeats)) repeats = 1;
      in_gap_pct = 0;
      out_stall_pct = 0;
      if (!$value$plusargs("size2=%d", size2)) size2 = size;
      if (!$value$plusargs("alt=%d", alt)) alt = 0;
      for (int i = 0; i < repeats; i++) begin
        queue.push_back(gen.make((i % 2 == 0) ? size : size2, alt ? 1'(i % 2) : 1'b0, kind));
      end
      wait_idle("one");
    end else begin
      phase_model();
      phase_sizes();
      phase_fullscale();
      phase_numpy();
      phase_unsupported();
      phase_backpressure();
      phase_stream();
      phase_gap();
      phase_latency();
      phase_reset();
    end

    $display("tb_dft: %0d transforms checked, worst RMS %.3f peak %.3f LSB (bounds %.2f, %.2f)",
             board.checked, board.worst_rms, board.worst_peak, RMS_BOUND, PEAK_BOUND);
    if (board.errors == 0 && board.checked > 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", board.errors);
    end
    $finish;
  end

endmodule
