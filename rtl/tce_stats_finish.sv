// Segment record assembly
module tce_stats_finish
  import tce_pkg::*;
#(
    parameter tce_cfg_t    CFG         = TCE_CFG,
    parameter int unsigned CHAN_WORD_W = MAX_ANT * 2 * 21 + 40,
    parameter int unsigned STALL_LIMIT = 16384
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic             [    NUM_CTX-1:0]      ctx_flush,
    input  port_timing_tab_t                        port_timing,
    // RE results
    input  logic                                    res_valid,
    output logic                                    res_pop,
    input  ctx_t                                    res_ctx,
    input  pidx_t                                   res_pidx,
    input  sym_t                                    res_sym,
    input  seg_t                                    res_seg,
    input  seg_entry_t                              res_entry,
    input  logic                                    res_pass_end,
    input  logic                                    res_first,
    input  logic             [           47:0]      res_energy_port,
    input  logic             [           47:0]      res_energy_free,
    input  logic             [            4:0]      res_port_res,
    input  logic             [            4:0]      res_free_res,
    input  logic             [ MAX_LAYERS-1:0]      res_present,
    input  logic             [ MAX_LAYERS-1:0]      res_fault,
    input  cplx24_t          [           35:0]      res_cov,
    input  bfp_exp_t                                res_cov_exp,
    // Channel window head
    input  logic                                    head_valid,
    input  ctx_t                                    head_ctx,
    input  pidx_t                                   head_pidx,
    input  seg_t                                    head_seg,
    input  logic             [ MAX_LAYERS-1:0][4:0] head_count,
    input  logic             [ MAX_LAYERS-1:0]      head_fault,
    output logic                                    head_release,
    input  logic                                    chan_taken,
    output logic                                    pass_done,
    output logic                                    fin_rd_en,
    output logic             [            1:0]      fin_rd_layer,
    input  logic             [CHAN_WORD_W-1:0]      fin_rd_data,
    // Records
    output logic                                    seg_rec_valid,
    input  logic                                    seg_rec_ready,
    output seg_rec_t                                seg_rec,
    output logic                                    sat_event,
    output logic             [    NUM_CTX-1:0]      busy
);

  localparam int unsigned NUM_ANT = CFG.num_antennas;
  localparam int unsigned S1_W = 21;
  localparam int unsigned S2_W = 40;
  localparam int unsigned M8_W = 26;
  localparam int unsigned X_W = 46;
  localparam int unsigned E_W = 48;
  localparam int unsigned D_W = 8;

  typedef logic signed [M8_W-1:0] m8_t;


  // --------------------------------------------------------------------------
  // Head selection
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    F_IDLE,
    F_RUN,
    F_BUILD,
    F_LAST
  } f_state_e;

  // Steps of F_RUN: the four channel words are read from step 0, the noise
  // lane takes its terms from TERM_STEP, the mean scaling runs from H_STEP,
  // and the noise is ready after RUN_STEPS
  localparam int unsigned TERM_STEP = 3;
  localparam int unsigned RELEASE_STEP = 6;
  localparam int unsigned H_STEP = 9;
  localparam int unsigned RUN_STEPS = 17;

  f_state_e state_q;
  logic     cur_flush;

  logic     head_match;
  logic     head_stale;
  logic     counts_done;
  logic     flush_res;

  assign flush_res = res_valid && ctx_flush[res_ctx];
  assign head_match = head_valid && res_valid && head_ctx == res_ctx && head_pidx == res_pidx
                   && head_seg == res_seg;
  assign head_stale = head_valid && res_valid
                   && (((head_ctx == res_ctx) && (head_pidx == res_pidx) && (head_seg < res_seg))
                       || (((head_ctx != res_ctx) || (head_pidx != res_pidx))
                           && (res_present != '0)));

  logic [MAX_LAYERS-1:0] short_layer;
  logic                  headless;

  // With no head, the segment has no channel sums at all
  assign headless = !head_valid;

  always_comb begin
    counts_done = 1'b1;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      short_layer[l] = res_present[l]
                    && (headless || (head_count[l] != 5'(12 * int'(res_entry.prb_count))));
      if (short_layer[l]) counts_done = 1'b0;
    end
  end

  logic start;
  logic skip;
  logic stalled;
  logic timed_out;
  logic [$clog2(STALL_LIMIT+1)-1:0] stall_q;

  assign skip  = (state_q == F_IDLE) && res_valid && !flush_res && !head_stale
              && (res_present == '0);
  assign start = (state_q == F_IDLE) && res_valid && !flush_res && !head_stale
              && (res_present != '0)
              && ((head_match && (counts_done || timed_out)) || (headless && timed_out));

  // A segment whose channel estimates stop coming is finished without them
  // once no estimate has been taken for STALL_LIMIT cycles, so that a lost
  // estimate cannot hold the pass until the watchdog. Its short layers leave
  // as layers that did not take part. The window stays empty when every
  // estimate of the last segments of a pass is lost, so the wait is timed
  // without a head as well.
  assign stalled   = (state_q == F_IDLE) && res_valid && !flush_res && !head_stale
                  && (res_present != '0) && (head_match || headless) && !counts_done
                  && !chan_taken;
  assign timed_out = 32'(stall_q) == STALL_LIMIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stall_q <= '0;
    else if (!stalled || start) stall_q <= '0;
    else if (!timed_out) stall_q <= stall_q + ($clog2(STALL_LIMIT + 1))'(1);
  end

  // --------------------------------------------------------------------------
  // Slot noise sums per context and segment
  // --------------------------------------------------------------------------
  logic               acc_rd_en;
  logic [E_W+D_W-1:0] acc_rd_data;
  logic               acc_wr_en;
  logic [E_W+D_W-1:0] acc_wr_data;
  logic [    SEG_W:0] acc_addr_q;

  assign acc_rd_en = start;

  tce_ram_1r1w #(
      .WIDTH(E_W + D_W),
      .DEPTH(NUM_CTX * 256)
  ) u_noise_ram (
      .clk    (clk),
      .wr_en  (acc_wr_en),
      .wr_addr(acc_addr_q),
      .wr_data(acc_wr_data),
      .rd_en  (acc_rd_en),
      .rd_addr({res_ctx, res_seg}),
      .rd_data(acc_rd_data)
  );

  // --------------------------------------------------------------------------
  // Captured segment
  // --------------------------------------------------------------------------
  ctx_t                        cur_ctx_q;
  pidx_t                       cur_pidx_q;
  sym_t                        cur_sym_q;
  seg_t                        cur_seg_q;
  seg_entry_t                  cur_entry_q;
  logic                        cur_end_q;
  logic                        cur_first_q;
  logic       [MAX_LAYERS-1:0] cur_present_q;
  cplx24_t    [          35:0] cur_cov_q;
  bfp_exp_t                    cur_cov_exp_q;
  logic       [MAX_LAYERS-1:0] cur_fault_q;
  logic       [       E_W-1:0] pass_energy_q;
  logic       [       D_W-1:0] pass_dof_q;
  logic       [       E_W-1:0] energy_acc_q;
  logic       [       D_W-1:0] dof_acc_q;
  logic       [           4:0] step_q;
  logic                        cur_headless_q;

  assign cur_flush = (state_q != F_IDLE) && ctx_flush[cur_ctx_q];

  // Keep a segment started without a head from releasing one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cur_headless_q <= 1'b0;
    else if (start) cur_headless_q <= headless;
  end

  always_ff @(posedge clk) begin
    if (start) begin
      logic [5:0] lanes_total;
      lanes_total = 6'(res_port_res);
      cur_ctx_q     <= res_ctx;
      cur_pidx_q    <= res_pidx;
      cur_sym_q     <= res_sym;
      cur_seg_q     <= res_seg;
      cur_entry_q   <= res_entry;
      cur_end_q     <= res_pass_end;
      cur_first_q   <= res_first;
      cur_present_q <= res_present & ~short_layer;
      cur_cov_q     <= res_cov;
      cur_cov_exp_q <= res_cov_exp;
      for (int l = 0; l < MAX_LAYERS; l++) begin
        cur_fault_q[l] <= res_entry.layer_valid[l]
                       && (res_fault[l] || (head_fault[l] && !headless) || !res_present[l]
                           || short_layer[l]);
      end
      // Count the degrees of freedom of this pass
      if (lanes_total > 6'($countones(res_present))) begin
        pass_energy_q <= res_energy_port + res_energy_free;
        pass_dof_q    <= D_W'(lanes_total) - D_W'($countones(res_present))
                       + D_W'(res_free_res);
      end else begin
        pass_energy_q <= res_energy_free;
        pass_dof_q    <= D_W'(res_free_res);
      end
      acc_addr_q <= {res_ctx, res_seg};
    end
  end

  // Add the pass to the slot sums
  assign acc_wr_en   = (state_q == F_RUN) && (step_q == '0) && !cur_flush;
  assign acc_wr_data = {energy_acc_q, dof_acc_q};

  always_comb begin
    logic [E_W-1:0] old_energy;
    logic [D_W-1:0] old_dof;
    old_energy = acc_rd_data[E_W+D_W-1:D_W];
    old_dof    = acc_rd_data[D_W-1:0];
    if (cur_first_q) begin
      energy_acc_q = pass_energy_q;
      dof_acc_q    = pass_dof_q;
    end else begin
      energy_acc_q = pass_energy_q + old_energy;
      dof_acc_q    = pass_dof_q + old_dof;
    end
  end

  logic [E_W-1:0] energy_keep_q;
  logic [D_W-1:0] dof_keep_q;

  always_ff @(posedge clk) begin
    if (acc_wr_en) begin
      energy_keep_q <= energy_acc_q;
      dof_keep_q    <= dof_acc_q;
    end
  end

  // --------------------------------------------------------------------------
  // Per-layer mean and spread, one channel word a cycle
  // --------------------------------------------------------------------------
  // The mean takes S1 times 5592405 (0x555555) as 5, 0x111 and 0x1001 in
  // shifts and adds, and each square is formed from 11- and 10-bit halves, so
  // that no product between two registers is wider than 18 by 18 bits.
  localparam int unsigned FIVE_W = S1_W + 3;
  localparam int unsigned P_W = S1_W + 12;
  localparam int unsigned W_W = S1_W + 24;
  localparam int unsigned SQ_W = 2 * S1_W + 1;

  typedef logic signed [FIVE_W-1:0] five_t;
  typedef logic signed [P_W-1:0] p_t;
  typedef logic signed [W_W-1:0] w_t;
  typedef logic signed [21:0] half_t;

  assign fin_rd_en    = (state_q == F_RUN) && (step_q < 5'(MAX_LAYERS));
  assign fin_rd_layer = step_q[1:0];

  logic                                         rd_valid_q;
  logic     [           1:0]                    rd_layer_q;
  logic                                         a_valid_q;
  logic     [           1:0]                    a_layer_q;
  five_t    [   MAX_ANT-1:0][        1:0]       a_five_q;
  half_t    [   MAX_ANT-1:0][        1:0]       a_high_q;
  half_t    [   MAX_ANT-1:0][        1:0]       a_mid_q;
  logic     [   MAX_ANT-1:0][        1:0][19:0] a_low_q;
  logic     [      S2_W+1:0]                    a_s2_q;
  logic                                         b_valid_q;
  logic     [           1:0]                    b_layer_q;
  p_t       [   MAX_ANT-1:0][        1:0]       b_p_q;
  logic     [   MAX_ANT-1:0][   SQ_W-1:0]       b_sq_q;
  logic     [       X_W-1:0]                    b_s2_q;
  logic                                         c_valid_q;
  logic     [           1:0]                    c_layer_q;
  w_t       [   MAX_ANT-1:0][        1:0]       c_w_q;
  logic     [       X_W-1:0]                    c_spread_q;
  m8_t      [MAX_LAYERS-1:0][MAX_ANT-1:0][ 1:0] mean_q;
  logic     [MAX_LAYERS-1:0][   M8_W-1:0]       mean_or_q;
  logic                                         h_valid_q;
  logic     [           1:0]                    h_layer_q;
  logic     [           4:0]                    h_amount_q;
  logic                                         h_zero_q;
  bfp_exp_t                                     h_exp_q;
  logic                                         h_sat_q;
  m8_t      [   MAX_ANT-1:0][        1:0]       h_mean;
  logic                                         h_sat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q <= 1'b0;
      rd_layer_q <= '0;
      a_valid_q  <= 1'b0;
      a_layer_q  <= '0;
      b_valid_q  <= 1'b0;
      b_layer_q  <= '0;
      c_valid_q  <= 1'b0;
      c_layer_q  <= '0;
    end else begin
      rd_valid_q <= fin_rd_en;
      rd_layer_q <= fin_rd_layer;
      a_valid_q  <= rd_valid_q;
      a_layer_q  <= rd_layer_q;
      b_valid_q  <= a_valid_q;
      b_layer_q  <= a_layer_q;
      c_valid_q  <= b_valid_q;
      c_layer_q  <= b_layer_q;
    end
  end

  // Stage A: five times each sum and the partial squares
  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [S1_W-1:0] v;
        logic signed [    10:0] v_high;
        logic        [     9:0] v_low;
        v = $signed(fin_rd_data[(2*a+c)*S1_W+:S1_W]);
        if (a >= NUM_ANT) v = '0;
        v_high = v[S1_W-1:10];
        v_low  = v[9:0];
        a_five_q[a][c] <= FIVE_W'(v) + (FIVE_W'(v) <<< 2);
        a_high_q[a][c] <= half_t'(v_high * v_high);
        a_mid_q[a][c]  <= half_t'(v_high * $signed({1'b0, v_low}));
        a_low_q[a][c]  <= v_low * v_low;
      end
    end
    a_s2_q <= (S2_W + 2)'(fin_rd_data[CHAN_WORD_W-1-:S2_W])
            + ((S2_W + 2)'(fin_rd_data[CHAN_WORD_W-1-:S2_W]) << 1);
  end

  // Stage B: times 0x111, the squares of each antenna, and 12 pc S2
  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      logic signed [SQ_W:0] sq;
      sq = '0;
      for (int c = 0; c < 2; c++) begin
        b_p_q[a][c] <= P_W'(a_five_q[a][c]) + (P_W'(a_five_q[a][c]) <<< 4)
                     + (P_W'(a_five_q[a][c]) <<< 8);
        sq = sq + ((SQ_W + 1)'(a_high_q[a][c]) <<< 20) + ((SQ_W + 1)'(a_mid_q[a][c]) <<< 11)
           + (SQ_W + 1)'(a_low_q[a][c]);
      end
      b_sq_q[a] <= SQ_W'(sq);
    end
    b_s2_q <= (cur_entry_q.prb_count == 2'd2) ? (X_W'(a_s2_q) << 3) : (X_W'(a_s2_q) << 2);
  end

  // Stage C: times 0x1001, and the spread
  always_ff @(posedge clk) begin
    logic [X_W-1:0] sq_total;
    for (int a = 0; a < MAX_ANT; a++) begin
      for (int c = 0; c < 2; c++) begin
        c_w_q[a][c] <= W_W'(b_p_q[a][c]) + (W_W'(b_p_q[a][c]) <<< 12);
      end
    end
    sq_total = '0;
    for (int a = 0; a < MAX_ANT; a++) sq_total = sq_total + X_W'(b_sq_q[a]);
    c_spread_q <= cur_present_q[b_layer_q] ? b_s2_q - sq_total : '0;
  end

  // Stage D: round the mean to 8 fraction bits
  always_ff @(posedge clk) begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (c_valid_q && (c_layer_q == 2'(l))) begin
        logic [M8_W-1:0] mag_or;
        mag_or = '0;
        for (int a = 0; a < MAX_ANT; a++) begin
          for (int c = 0; c < 2; c++) begin
            m8_t  m;
            logic round_bit;
            if (cur_entry_q.prb_count == 2'd2) begin
              m         = M8_W'(c_w_q[a][c] >>> 19);
              round_bit = c_w_q[a][c][18];
            end else begin
              m         = M8_W'(c_w_q[a][c] >>> 18);
              round_bit = c_w_q[a][c][17];
            end
            m = m + M8_W'(round_bit);
            if (!cur_present_q[l]) m = '0;
            mean_q[l][a][c] <= m;
            mag_or = mag_or | (m[M8_W-1] ? M8_W'(-m) : M8_W'(m));
          end
        end
        mean_or_q[l] <= mag_or;
      end else if (h_valid_q && (h_layer_q == 2'(l))) begin
        mean_q[l] <= h_mean;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Mean exponent, then every layer scaled to 16 bits one layer a cycle
  // --------------------------------------------------------------------------
  // Scale by a right shift of m 2^15 by the bit length b of the largest
  // magnitude, which is m 2^(15 - b) and rounds only where b > 15.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_valid_q <= 1'b0;
      h_layer_q <= '0;
    end else begin
      h_valid_q <= (state_q == F_RUN) && (step_q >= 5'(H_STEP)) && (step_q < 5'(H_STEP + MAX_LAYERS));
      h_layer_q <= 2'(step_q - 5'(H_STEP));
    end
  end

  always_ff @(posedge clk) begin
    if ((state_q == F_RUN) && (step_q == 5'(H_STEP - 1))) begin
      logic [M8_W-1:0] mag_all;
      logic [     6:0] b;
      mag_all = '0;
      for (int l = 0; l < MAX_LAYERS; l++) mag_all = mag_all | mean_or_q[l];
      b = tce_stats_pkg::bitlen64(64'(mag_all));
      h_amount_q <= 5'(b);
      h_zero_q   <= b == '0;
      h_exp_q    <= (b == '0) ? bfp_exp_t'(-23) : bfp_exp_t'(int'(b) - 38);
      h_sat_q    <= 1'b0;
    end else if (h_valid_q && h_sat) begin
      h_sat_q <= 1'b1;
    end
  end

  always_comb begin
    h_sat = 1'b0;
    for (int a = 0; a < MAX_ANT; a++) begin
      for (int c = 0; c < 2; c++) begin
        logic signed [M8_W+14:0] scaled;
        logic signed [     17:0] r;
        logic                    round_bit;
        scaled    = (M8_W + 15)'(mean_q[h_layer_q][a][c]) <<< 15;
        round_bit = (h_amount_q != '0) && scaled[6'(h_amount_q)-6'd1];
        scaled    = scaled >>> h_amount_q;
        r         = scaled[17:0] + 18'(round_bit);
        if (r > 18'sd32767) begin
          r = 18'sd32767;
          if (!h_zero_q) h_sat = 1'b1;
        end
        if (h_zero_q) r = '0;
        h_mean[a][c] = M8_W'(r);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Noise terms
  // --------------------------------------------------------------------------
  mant_t          noise_mant_q;
  bfp_exp_t       noise_exp_q;
  logic           noise_sat_q;
  logic           term_valid;
  logic     [2:0] term_index;

  // The residual term enters first, then each layer's spread as stage C
  // finishes it
  assign term_valid = (state_q == F_RUN) && (step_q >= 5'(TERM_STEP))
                   && (step_q < 5'(TERM_STEP + MAX_LAYERS + 1)) && !cur_flush;
  assign term_index = 3'(step_q - 5'(TERM_STEP));

  tce_stats_noise #(
      .CFG(CFG)
  ) u_noise (
      .clk        (clk),
      .rst_n      (rst_n),
      .cancel     (cur_flush),
      .term_valid (term_valid),
      .term_index (term_index),
      .term_value ((term_index == '0) ? energy_keep_q : 48'(c_spread_q)),
      .term_enable((term_index == '0) ? (dof_keep_q != '0) : cur_present_q[2'(term_index-3'd1)]),
      .dof        (dof_keep_q[6:0]),
      .prb_count  (cur_entry_q.prb_count),
      .noise_mant (noise_mant_q),
      .noise_exp  (noise_exp_q),
      .noise_sat  (noise_sat_q)
  );

  // --------------------------------------------------------------------------
  // Record, held one behind so that the last of a pass can be marked
  // --------------------------------------------------------------------------
  seg_rec_t                      build;
  port_timing_t [MAX_LAYERS-1:0] layer_timing;

  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      layer_timing[l] = port_timing[cur_ctx_q][cur_entry_q.layer_user[l]][cur_entry_q.layer_port[l]];
    end
  end

  always_comb begin
    build = '0;
    build.ctx = cur_ctx_q;
    build.pidx = cur_pidx_q;
    build.sym = cur_sym_q;
    build.seg = cur_seg_q;
    build.entry = cur_entry_q;
    build.noise_mant = noise_mant_q;
    build.noise_exp = noise_exp_q;
    build.layer_fault = cur_fault_q;
    build.cov = cur_cov_q;
    build.cov_exp = cur_cov_exp_q;
    build.h_exp = h_exp_q;
    build.last = 1'b0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      if (cur_entry_q.layer_valid[l] && layer_timing[l].valid) begin
        build.phase_step[l] = layer_timing[l].phase_step;
      end
      for (int a = 0; a < MAX_ANT; a++) begin
        build.h_mean[l][a].re = mean_q[l][a][0][15:0];
        build.h_mean[l][a].im = mean_q[l][a][1][15:0];
      end
    end
  end

  seg_rec_t pend_q;
  logic     pend_valid_q;
  seg_rec_t out_q;
  logic     out_valid_q;
  logic     out_take;
  logic     build_sat_q;
  logic     pend_drop;
  logic     out_drop;
  logic     pend_live;
  logic     out_free;

  assign out_take      = out_valid_q && seg_rec_ready;
  assign seg_rec_valid = out_valid_q;
  assign seg_rec       = out_q;

  // Records of a flushed context are dropped whatever the state
  assign pend_drop     = pend_valid_q && ctx_flush[pend_q.ctx];
  assign out_drop      = out_valid_q && ctx_flush[out_q.ctx];
  assign pend_live     = pend_valid_q && !pend_drop;
  assign out_free      = !out_valid_q || out_take || out_drop;

  // Pass end of a segment that sends no record
  logic skip_end;
  assign skip_end = skip && res_pass_end;

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= F_IDLE;
      step_q       <= '0;
      pend_valid_q <= 1'b0;
      out_valid_q  <= 1'b0;
      build_sat_q  <= 1'b0;
    end else begin
      build_sat_q <= 1'b0;
      if (out_take || out_drop) out_valid_q <= 1'b0;
      if (pend_drop) pend_valid_q <= 1'b0;
      if (cur_flush) begin
        state_q <= F_IDLE;
      end else begin
        case (state_q)
          F_IDLE: begin
            step_q <= '0;
            if (start) state_q <= F_RUN;
            else if (skip_end && pend_live) state_q <= F_LAST;
          end
          F_RUN: begin
            step_q <= step_q + 5'd1;
            if (step_q == 5'(RUN_STEPS - 1)) state_q <= F_BUILD;
          end
          F_BUILD: begin
            if (!pend_live) begin
              pend_q       <= build;
              pend_valid_q <= 1'b1;
              build_sat_q  <= h_sat_q;
              state_q      <= cur_end_q ? F_LAST : F_IDLE;
            end else if (out_free) begin
              out_q        <= pend_q;
              out_valid_q  <= 1'b1;
              pend_q       <= build;
              pend_valid_q <= 1'b1;
              build_sat_q  <= h_sat_q;
              state_q      <= cur_end_q ? F_LAST : F_IDLE;
            end
          end
          F_LAST: begin
            if (!pend_live) begin
              state_q <= F_IDLE;
            end else if (out_free) begin
              out_q        <= pend_q;
              out_q.last   <= 1'b1;
              out_valid_q  <= 1'b1;
              pend_valid_q <= 1'b0;
              state_q      <= F_IDLE;
            end
          end
          default: state_q <= F_IDLE;
        endcase
      end
    end
  end

  assign res_pop = start || skip || (flush_res && state_q == F_IDLE);

  // A pass is done for the channel path when its last result is taken, or
  // when the context it belongs to is flushed
  logic mid_pass_q;
  ctx_t mid_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_pass_q <= 1'b0;
      mid_ctx_q  <= '0;
    end else if (start || skip) begin
      mid_pass_q <= !res_pass_end;
      mid_ctx_q  <= res_ctx;
    end else if (mid_pass_q && ctx_flush[mid_ctx_q]) begin
      mid_pass_q <= 1'b0;
    end
  end

  assign pass_done = ((start || skip) && res_pass_end) || (mid_pass_q && ctx_flush[mid_ctx_q]);
  // The head is released once its four words have been read
  assign head_release = ((state_q == F_IDLE)
                         && (head_stale || (skip && head_match)
                             || (head_valid && ctx_flush[head_ctx])))
                     || ((state_q == F_RUN) && (step_q == 5'(RELEASE_STEP)) && !cur_flush
                         && !cur_headless_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sat_event <= 1'b0;
    else sat_event <= build_sat_q || (state_q == F_BUILD && noise_sat_q);
  end

  logic [NUM_CTX-1:0] sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) sent_q[c] <= out_take && out_q.ctx == ctx_t'(c);
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      busy[c] = sent_q[c] || (out_valid_q && out_q.ctx == ctx_t'(c))
             || (pend_valid_q && pend_q.ctx == ctx_t'(c))
             || ((state_q != F_IDLE) && cur_ctx_q == ctx_t'(c));
    end
  end

`ifndef SYNTHESIS
  // Assertions
  seg_rec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    seg_rec_valid && !seg_rec_ready && !ctx_flush[seg_rec.ctx]
    |=> seg_rec_valid && $stable(
      seg_rec
  ));

  spread_not_negative_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    b_valid_q && cur_present_q[b_layer_q] |-> b_s2_q >= X_W'(b_sq_q[0]));

  spread_in_step_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    term_valid && (term_index != '0) |-> c_valid_q && (c_layer_q == 2'(term_index - 3'd1)));

  segment_size_a :
  assert property (@(posedge clk) disable iff (!rst_n)
    state_q == F_RUN |-> cur_entry_q.prb_count inside {2'd1, 2'd2});
`endif

endmodule
