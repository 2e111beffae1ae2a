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
  localparam logic [22:0] RECIP_THREE = 23'd5592405;

  typedef logic signed [M8_W-1:0] m8_t;


  // --------------------------------------------------------------------------
  // Head selection
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    F_IDLE,
    F_READ,
    F_LAYER,
    F_TERMS,
    F_PRODUCTS,
    F_SUM,
    F_NORM,
    F_BUILD,
    F_EMIT,
    F_LAST
  } f_state_e;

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
  logic       [           2:0] step_q;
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
  assign acc_wr_en   = (state_q == F_READ) && (step_q == 3'd0) && !cur_flush;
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
  // Per-layer mean and spread
  // --------------------------------------------------------------------------
  assign fin_rd_en    = (state_q == F_READ);
  assign fin_rd_layer = step_q[1:0];

  logic                                      lay_valid_q;
  logic        [           1:0]              lay_layer_q;
  logic signed [          44:0]              lay_mean_re_q[MAX_ANT];
  logic signed [          44:0]              lay_mean_im_q[MAX_ANT];
  logic        [          42:0]              lay_sq_q     [MAX_ANT];
  logic        [       X_W-1:0]              lay_s2_q;

  m8_t         [MAX_LAYERS-1:0][MAX_ANT-1:0] mean_re_q;
  m8_t         [MAX_LAYERS-1:0][MAX_ANT-1:0] mean_im_q;
  logic        [MAX_LAYERS-1:0][   M8_W-1:0] mean_or_q;
  logic        [MAX_LAYERS-1:0][    X_W-1:0] spread_q;

  // Products of the word read in the previous cycle
  always_ff @(posedge clk) begin
    for (int a = 0; a < MAX_ANT; a++) begin
      logic signed [S1_W-1:0] re;
      logic signed [S1_W-1:0] im;
      re = $signed(fin_rd_data[2*a*S1_W+:S1_W]);
      im = $signed(fin_rd_data[(2*a+1)*S1_W+:S1_W]);
      if (a < NUM_ANT) begin
        lay_mean_re_q[a] <= 45'(re) * $signed({1'b0, RECIP_THREE});
        lay_mean_im_q[a] <= 45'(im) * $signed({1'b0, RECIP_THREE});
        lay_sq_q[a]      <= 43'(re * re) + 43'(im * im);
      end else begin
        lay_mean_re_q[a] <= '0;
        lay_mean_im_q[a] <= '0;
        lay_sq_q[a]      <= '0;
      end
    end
    lay_s2_q <= X_W'(fin_rd_data[CHAN_WORD_W-1-:S2_W]) * X_W'(12 * int'(cur_entry_q.prb_count));
  end

  // Products are ready two cycles after the read
  logic       rd_valid_q;
  logic [1:0] rd_layer_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_q  <= 1'b0;
      rd_layer_q  <= '0;
      lay_valid_q <= 1'b0;
      lay_layer_q <= '0;
    end else begin
      rd_valid_q  <= fin_rd_en;
      rd_layer_q  <= fin_rd_layer;
      lay_valid_q <= rd_valid_q;
      lay_layer_q <= rd_layer_q;
    end
  end

  // Round the mean and finish the spread
  always_ff @(posedge clk) begin
    if (lay_valid_q) begin
      logic [ X_W-1:0] sq_total;
      logic [M8_W-1:0] mag_or;
      int              n;
      n = 17 + int'(cur_entry_q.prb_count);
      sq_total = '0;
      mag_or = '0;
      for (int a = 0; a < MAX_ANT; a++) begin
        m8_t re;
        m8_t im;
        re = M8_W'((lay_mean_re_q[a] + (45'sd1 <<< (n - 1))) >>> n);
        im = M8_W'((lay_mean_im_q[a] + (45'sd1 <<< (n - 1))) >>> n);
        if (!cur_present_q[lay_layer_q]) begin
          re = '0;
          im = '0;
        end
        mean_re_q[lay_layer_q][a] <= re;
        mean_im_q[lay_layer_q][a] <= im;
        mag_or = mag_or | (re[M8_W-1] ? M8_W'(-re) : M8_W'(re))
               | (im[M8_W-1] ? M8_W'(-im) : M8_W'(im));
        sq_total = sq_total + X_W'(lay_sq_q[a]);
      end
      mean_or_q[lay_layer_q] <= mag_or;
      spread_q[lay_layer_q]  <= cur_present_q[lay_layer_q] ? lay_s2_q - sq_total : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Noise terms
  // --------------------------------------------------------------------------
  mant_t    noise_mant_q;
  bfp_exp_t noise_exp_q;
  logic     noise_sat_q;

  tce_stats_noise #(
      .CFG(CFG)
  ) u_noise (
      .clk        (clk),
      .terms_en   (state_q == F_TERMS),
      .products_en(state_q == F_PRODUCTS),
      .sum_en     (state_q == F_SUM),
      .norm_en    (state_q == F_NORM),
      .energy     (energy_keep_q),
      .dof        (dof_keep_q),
      .spread     (spread_q),
      .present    (cur_present_q),
      .prb_count  (cur_entry_q.prb_count),
      .noise_mant (noise_mant_q),
      .noise_exp  (noise_exp_q),
      .noise_sat  (noise_sat_q)
  );

  // --------------------------------------------------------------------------
  // Record, held one behind so that the last of a pass can be marked
  // --------------------------------------------------------------------------
  seg_rec_t                      build;
  logic                          build_sat;
  port_timing_t [MAX_LAYERS-1:0] layer_timing;

  always_comb begin
    for (int l = 0; l < MAX_LAYERS; l++) begin
      layer_timing[l] = port_timing[cur_ctx_q][cur_entry_q.layer_user[l]][cur_entry_q.layer_port[l]];
    end
  end

  always_comb begin
    logic [M8_W-1:0] mag_all;
    int              b;
    int              sh;
    build = '0;
    build_sat = 1'b0;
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
    build.last = 1'b0;
    mag_all = '0;
    for (int l = 0; l < MAX_LAYERS; l++) begin
      mag_all = mag_all | mean_or_q[l];
      if (cur_entry_q.layer_valid[l] && layer_timing[l].valid) begin
        build.phase_step[l] = layer_timing[l].phase_step;
      end
    end
    b = int'(tce_stats_pkg::bitlen64(64'(mag_all)));
    sh = b - 15;
    build.h_exp = (b == 0) ? bfp_exp_t'(-23) : bfp_exp_t'(sh - 23);
    for (int l = 0; l < MAX_LAYERS; l++) begin
      for (int a = 0; a < MAX_ANT; a++) begin
        logic signed [M8_W:0] re;
        logic signed [M8_W:0] im;
        if (sh > 0) begin
          re = ((M8_W + 1)'(mean_re_q[l][a]) + ((M8_W + 1)'(1) <<< (sh - 1))) >>> sh;
          im = ((M8_W + 1)'(mean_im_q[l][a]) + ((M8_W + 1)'(1) <<< (sh - 1))) >>> sh;
        end else begin
          re = (M8_W + 1)'(mean_re_q[l][a]) <<< (-sh);
          im = (M8_W + 1)'(mean_im_q[l][a]) <<< (-sh);
        end
        if (re > 32767) begin
          re = 32767;
          build_sat = 1'b1;
        end
        if (im > 32767) begin
          im = 32767;
          build_sat = 1'b1;
        end
        if (b == 0) begin
          re = '0;
          im = '0;
        end
        build.h_mean[l][a].re = re[15:0];
        build.h_mean[l][a].im = im[15:0];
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
            if (start) state_q <= F_READ;
            else if (skip_end && pend_live) state_q <= F_LAST;
          end
          F_READ: begin
            step_q <= step_q + 3'd1;
            if (step_q == 3'(MAX_LAYERS - 1)) state_q <= F_LAYER;
          end
          F_LAYER: begin
            step_q <= step_q + 3'd1;
            if (step_q == 3'(MAX_LAYERS + 2)) state_q <= F_TERMS;
          end
          F_TERMS:    state_q <= F_PRODUCTS;
          F_PRODUCTS: state_q <= F_SUM;
          F_SUM:      state_q <= F_NORM;
          F_NORM:     state_q <= F_BUILD;
          F_BUILD: begin
            if (!pend_live) begin
              pend_q       <= build;
              pend_valid_q <= 1'b1;
              build_sat_q  <= build_sat;
              state_q      <= cur_end_q ? F_LAST : F_IDLE;
            end else if (out_free) begin
              out_q        <= pend_q;
              out_valid_q  <= 1'b1;
              pend_q       <= build;
              pend_valid_q <= 1'b1;
              build_sat_q  <= build_sat;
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
          default:    state_q <= F_IDLE;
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
                     || ((state_q == F_LAYER) && (step_q == 3'(MAX_LAYERS + 2)) && !cur_flush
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
    lay_valid_q && cur_present_q[lay_layer_q] |-> lay_s2_q >= X_W'(lay_sq_q[0]));
`endif

endmodule
